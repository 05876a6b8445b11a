// Host access: CPU reads and writes of GPU memory through the host-access master
#include "helpers.h"
#include "traffic.h"

namespace tb {

namespace {

constexpr uint64_t kHostRegion = 0x1000000;

std::vector<uint64_t> host_lines(int count, uint64_t base = kHostRegion) {
  std::vector<uint64_t> lines;
  for (int index = 0; index < count; ++index) lines.push_back(base + static_cast<uint64_t>(index) * 3);
  return lines;
}

bool host_idle(Env& env) {
  for (const auto& agent : env.host)
    if (!agent->idle()) return false;
  return env.gmem.idle();
}

void host_traffic(Env& env, int issue_pct, const std::vector<uint64_t>& lines, int read_pct = 50) {
  for (auto& agent : env.host) {
    agent->config.issue_pct = issue_pct;
    agent->config.lines = lines;
    agent->config.read_pct = read_pct;
  }
}

void host_stop(Env& env) {
  for (auto& agent : env.host) agent->config.issue_pct = 0;
}

// Memory with random latency, reordering and backpressure on every channel
void busy_memory(Env& env) {
  GmemConfig& config = env.gmem.config;
  config.aw_ready_pct = 60;
  config.w_ready_pct = 55;
  config.ar_ready_pct = 65;
  config.b_valid_pct = 70;
  config.r_valid_pct = 70;
  config.min_latency = 1;
  config.max_latency = 80;
  config.reorder = true;
  for (auto& agent : env.home) agent->config.hcmp_credit_pct = 50;
}

void host_finish(Env& env, Cycle limit = 100000) {
  host_stop(env);
  env.run_until([&] { return host_idle(env); }, limit, "every host request answered");
  env.host_model.check_end();
  uint64_t sent = 0;
  for (const auto& agent : env.host) sent += agent->reads_sent + agent->writes_sent;
  env.note("%llu host requests sent, peak %d outstanding on the master", static_cast<unsigned long long>(sent),
           env.gmem.peak_outstanding);
}

void expect_answer(Env& env, const HostReqPtr& req, int op, const char* what) {
  if (!req->done)
    env.error("%s: no answer", what);
  else if (req->answer_op != op)
    env.error("%s: answered %s, expected %s", what, link_op_name(req->answer_op), link_op_name(op));
}

bool wait_host(Env& env, const std::vector<HostReqPtr>& reqs, Cycle limit = 20000) {
  return env.run_until(
      [&] {
        for (const HostReqPtr& req : reqs)
          if (!req->done && !req->abandoned) return false;
        return true;
      },
      limit, "host answers");
}

std::vector<uint8_t> line_pattern(int seed) { return pattern(kLineBytes, seed); }

// Shows the strays and waits until the master takes them, true if in one cycle
bool send_strays(Env& env, bool& quiet, const std::vector<int>& b_ids, const std::vector<int>& r_ids) {
  const uint64_t before = env.gmem.strays_taken;
  const uint64_t count = b_ids.size() + r_ids.size();
  quiet = false;
  for (int id : b_ids) env.gmem.stray_b(id);
  for (int id : r_ids) env.gmem.stray_r(id);
  env.run_until([&] { return env.gmem.strays_taken != before; }, 2000, "the first stray answer taken");
  const bool together = env.gmem.strays_taken == before + count;
  env.run_until([&] { return env.gmem.strays_taken == before + count; }, 2000, "the stray answers taken");
  return together;
}

// Reports of the strays, then a clear and a wait with no stray
void check_stray_reports(Env& env, bool& quiet, uint32_t status, const char* what) {
  CtrlModel& ctrl = env.ctrl;
  env.run(100);
  ctrl.expect(BTH_ERR_STATUS, ~0u, status, what);
  expect_error_info(env, BTH_ERR_TYPE_HOST_STRAY, 0, 0, kStatusLinkErr, 0, what);
  ctrl.expect(BTH_IRQ_STATUS, ~0u, BTH_IRQ_ERROR, what);
  if (!env.pins.irq) env.error("%s: bth_irq low with IRQ_STATUS bit 1 set and enabled", what);

  ctrl.write(BTH_ERR_STATUS, BTH_ERR_CAPTURED | BTH_ERR_MORE);
  ctrl.write(BTH_IRQ_STATUS, BTH_IRQ_ERROR);
  env.run(2);
  quiet = true;
  env.run(300);
  const std::string after = std::string(what) + ", after the clear";
  ctrl.expect(BTH_ERR_STATUS, ~0u, 0, after.c_str());
  ctrl.expect(BTH_IRQ_STATUS, ~0u, 0, after.c_str());
}

}  // namespace

// Random host reads and writes on every link, with every memory behaviour
TOP_TEST(top_host_random, 400000) {
  env.start();
  busy_memory(env);
  std::vector<uint64_t> lines = host_lines(24);

  // Lines that share the 20-bit hash with others, and the top of the address space
  lines.push_back(lines[0] ^ ((uint64_t{1} << 20) | 1));
  lines.push_back(lines[1] ^ ((uint64_t{1} << 21) | 2));
  lines.push_back(0x3FFFFFFFFFFull);
  lines.push_back(0x2AAAAAAAAAAull);
  env.gmem.config.error_lines[lines[5]] = kRespSlverr;
  env.gmem.config.error_lines[lines[11]] = kRespDecerr;
  env.gmem.config.error_lines[lines[17]] = kRespExokay;
  host_traffic(env, 60, lines);
  env.run(20000);
  host_finish(env);
  if (env.host_model.reads_checked == 0 || env.host_model.writes_checked == 0 || env.host_model.errors_checked == 0)
    env.error("host traffic left reads, writes or errors unchecked");
}

// A read of a line waits for the B of an earlier write to it
TOP_TEST(top_host_read_after_write, 200000) {
  env.start();
  env.gmem.config.min_latency = 150;
  env.gmem.config.max_latency = 150;
  for (int link = 0; link < kLinks; ++link) {
    HostAgent& cpu = *env.host[link];
    const uint64_t line = kHostRegion + 0x100 + static_cast<uint64_t>(link);
    const std::vector<uint8_t> data = line_pattern(link + 1);
    HostReqPtr write = cpu.write(line, ~uint64_t{0}, data.data());
    HostReqPtr read = cpu.read(line);
    const std::vector<uint8_t> partial = line_pattern(link + 7);
    HostReqPtr write_partial = cpu.write(line, 0x00FF00FF00FF00F0ull, partial.data());
    HostReqPtr read_partial = cpu.read(line);
    wait_host(env, {write, read, write_partial, read_partial});
    expect_answer(env, write, kMsgHwrAck, "write");
    expect_answer(env, read, kMsgHrdData, "read after write");
    expect_answer(env, read_partial, kMsgHrdData, "read after partial write");
    if (read->done && write->b_seen && read->answered < write->b_time)
      env.error("link %d: read answered at cycle %llu, before the B of the earlier write at %llu", link,
                static_cast<unsigned long long>(read->answered), static_cast<unsigned long long>(write->b_time));
  }

  // A write acknowledged on one link is seen by a read on another
  if (kLinks > 1) {
    const uint64_t line = kHostRegion + 0x180;
    const std::vector<uint8_t> data = line_pattern(9);
    HostReqPtr write = env.host[0]->write(line, ~uint64_t{0}, data.data());
    wait_host(env, {write});
    HostReqPtr read = env.host[1]->read(line);
    wait_host(env, {read});
    expect_answer(env, read, kMsgHrdData, "read on the other link");
  }
  host_finish(env);
}

// A read of another line may pass an outstanding write
TOP_TEST(top_host_read_other_line, 200000) {
  env.start();
  env.gmem.config.min_latency = 300;
  env.gmem.config.max_latency = 300;
  int passed = 0;
  for (int link = 0; link < kLinks; ++link) {
    HostAgent& cpu = *env.host[link];
    const uint64_t line = kHostRegion + 0x200 + static_cast<uint64_t>(link) * 8;
    const std::vector<uint8_t> data = line_pattern(link + 3);
    HostReqPtr write = cpu.write(line, ~uint64_t{0}, data.data());
    env.run_until([&] { return write->version >= 0 || write->done; }, 2000, "the write on the master");
    env.gmem.config.min_latency = 5;
    env.gmem.config.max_latency = 5;
    HostReqPtr read = cpu.read(line + 1);
    HostReqPtr same = cpu.read(line);
    wait_host(env, {write, read, same});
    expect_answer(env, read, kMsgHrdData, "read of another line");
    expect_answer(env, same, kMsgHrdData, "read of the written line");
    if (read->done && write->b_seen && read->answered < write->b_time) ++passed;
    env.gmem.config.min_latency = 300;
    env.gmem.config.max_latency = 300;
  }
  env.note("%d of %d reads of another line passed the outstanding write", passed, kLinks);

  // A line of the same 20-bit hash may wait like the written line, and must
  // still return its own data
  const uint64_t line = kHostRegion + 0x240;
  const uint64_t alias = line ^ ((uint64_t{1} << 20) | 1);
  if (line_hash(alias) != line_hash(line)) env.error("lines %#llx and %#llx do not share a hash",
                                                     static_cast<unsigned long long>(line),
                                                     static_cast<unsigned long long>(alias));
  const std::vector<uint8_t> data = line_pattern(12);
  HostReqPtr write = env.host[0]->write(line, ~uint64_t{0}, data.data());
  HostReqPtr read = env.host[0]->read(alias);
  wait_host(env, {write, read});
  expect_answer(env, read, kMsgHrdData, "read of a line of the same hash");
  env.note("read of a line of the same hash %s the write's B",
           read->done && write->b_seen && read->answered < write->b_time ? "passed" : "waited for");
  host_finish(env);
}

// One hcmp credit, returned slowly, holds the answers back
TOP_TEST(top_host_hcmp_stall, 200000) {
  env.start();
  busy_memory(env);
  for (auto& agent : env.home) {
    agent->config.hcmp_credits = 1;
    agent->config.hcmp_credit_pct = 5;
  }
  env.assert_reset();
  env.run(3);
  env.release_reset();
  env.run_until([&] { return env.links_up(); }, kInitCycles + 2000, "link reset handshake after reset");
  host_traffic(env, 30, host_lines(8, kHostRegion + 0xF00));
  env.run(6000);
  host_finish(env, 200000);
}

// The master holds 64 transactions outstanding and a 65th waits
TOP_TEST(top_host_outstanding, 200000) {
  env.start();
  env.gmem.config.hold = true;
  const int total = 65 + 16;
  std::vector<HostReqPtr> reqs;
  for (int index = 0; index < total; ++index) {
    HostAgent& cpu = *env.host[index % kLinks];
    const uint64_t line = kHostRegion + 0x400 + static_cast<uint64_t>(index);
    if (index % 3 == 2) {
      const std::vector<uint8_t> data = line_pattern(index);
      reqs.push_back(cpu.write(line, ~uint64_t{0}, data.data()));
    } else {
      reqs.push_back(cpu.read(line));
    }
  }
  env.run_until([&] { return env.now > env.gmem.last_request + 400 && env.gmem.outstanding() > 0; }, 20000,
                "the master to stop issuing");
  env.note("held memory: %d outstanding on the master, peak %d", env.gmem.outstanding(), env.gmem.peak_outstanding);
  if (env.gmem.outstanding() != 64)
    env.error("the master stopped at %d transactions outstanding, the specification gives 64",
              env.gmem.outstanding());

  // One answer frees one place, and exactly one more request goes out
  const uint64_t issued = env.gmem.ar_count + env.gmem.aw_count;
  env.gmem.config.hold_leak = 1;
  env.run_until([&] { return env.gmem.ar_count + env.gmem.aw_count > issued; }, 2000, "the 65th transaction");
  env.run(400);
  if (env.gmem.ar_count + env.gmem.aw_count != issued + 1 || env.gmem.outstanding() != 64)
    env.error("after one answer %llu more transactions went out, %d outstanding",
              static_cast<unsigned long long>(env.gmem.ar_count + env.gmem.aw_count - issued),
              env.gmem.outstanding());
  env.gmem.config.hold = false;
  wait_host(env, reqs, 40000);
  host_finish(env);
}

// Writes stay in order while the memory would reorder answers of different IDs
TOP_TEST(top_host_write_order, 300000) {
  env.start();
  GmemConfig& memory = env.gmem.config;
  memory.min_latency = 1;
  memory.max_latency = 120;
  memory.reorder = true;
  memory.b_valid_pct = 50;
  memory.w_ready_pct = 70;
  const std::vector<uint64_t> lines = host_lines(4, kHostRegion + 0x800);
  host_traffic(env, 70, lines, 15);
  for (auto& agent : env.host) agent->config.full_mask_pct = 10;
  env.run(15000);
  host_finish(env);
}

// SLVERR and DECERR answers leave memory untouched and come back as HERR.
// EXOKAY is a success, and an empty mask still makes a write.
TOP_TEST(top_host_errors, 200000) {
  env.start();
  const uint64_t slverr_line = kHostRegion + 0xA00;
  const uint64_t decerr_line = kHostRegion + 0xA40;
  const uint64_t good_line = kHostRegion + 0xA80;
  const uint64_t exokay_line = kHostRegion + 0xAC0;
  env.gmem.config.error_lines[slverr_line] = kRespSlverr;
  env.gmem.config.error_lines[exokay_line] = kRespExokay;
  env.gmem.config.error_lines[decerr_line] = kRespDecerr;
  env.gmem.config.min_latency = 3;
  env.gmem.config.max_latency = 40;
  for (int link = 0; link < kLinks; ++link) {
    HostAgent& cpu = *env.host[link];
    const std::vector<uint8_t> data = line_pattern(20 + link);
    std::vector<HostReqPtr> bad = {cpu.write(slverr_line, ~uint64_t{0}, data.data()), cpu.read(slverr_line),
                                   cpu.write(decerr_line, 0xFFull, data.data()), cpu.read(decerr_line),
                                   cpu.write(slverr_line, 0, data.data())};
    std::vector<HostReqPtr> good = {cpu.write(good_line + static_cast<uint64_t>(link), ~uint64_t{0}, data.data()),
                                    cpu.read(good_line + static_cast<uint64_t>(link)),
                                    cpu.write(exokay_line, 0xF0F0ull << (8 * link), data.data()),
                                    cpu.read(exokay_line),
                                    cpu.write(good_line + static_cast<uint64_t>(link), 0, data.data())};
    std::vector<HostReqPtr> all = bad;
    all.insert(all.end(), good.begin(), good.end());
    wait_host(env, all);
    for (const HostReqPtr& req : bad) expect_answer(env, req, kMsgHerr, "access answered with an AXI error");
    expect_answer(env, good[0], kMsgHwrAck, "write beside the errors");
    expect_answer(env, good[1], kMsgHrdData, "read beside the errors");
    expect_answer(env, good[2], kMsgHwrAck, "write answered EXOKAY");
    expect_answer(env, good[3], kMsgHrdData, "read answered EXOKAY");
    expect_answer(env, good[4], kMsgHwrAck, "write with an empty mask");
  }
  host_finish(env);
}

// Resets in mid-traffic. Requests queued through each reset go out in the
// first cycle the link allows, the one after the socket's LRST_ACK.
TOP_TEST(top_host_reset, 400000) {
  env.start();
  busy_memory(env);
  const std::vector<uint64_t> lines = host_lines(16, kHostRegion + 0xC00);
  for (int round = 0; round < 3; ++round) {
    host_traffic(env, 60, lines);
    env.run(2000 + env.rng.below(3000));
    int open = 0;
    for (const auto& agent : env.host) open += agent->open();
    env.note("reset with %d host requests open and %d on the master, round %d", open, env.gmem.outstanding(), round);
    host_stop(env);
    for (auto& agent : env.host) agent->drop_queue();
    env.assert_reset();
    env.run(1 + env.rng.below(5));

    std::vector<HostReqPtr> first;
    for (int link = 0; link < kLinks; ++link) {
      const std::vector<uint8_t> data = line_pattern(40 + round);
      const uint64_t line = lines[static_cast<size_t>(link)];
      first.push_back(round % 2 ? env.host[link]->write(line, ~uint64_t{0}, data.data()) : env.host[link]->read(line));
    }
    env.release_reset();
    env.run_until([&] { return env.links_up(); }, kInitCycles + 2000, "link reset handshake after reset");
    env.run_until(
        [&] {
          for (const HostReqPtr& req : first)
            if (req->sent == kNever) return false;
          return true;
        },
        4000, "the first host requests after reset");
    for (int link = 0; link < kLinks; ++link) {
      const Cycle allowed = env.home[link]->lrst_ack_sent;
      const HostReqPtr& req = first[static_cast<size_t>(link)];
      if (allowed == kNever || req->sent != allowed + 1)
        env.error("link %d: first host request sent at cycle %llu, not in the cycle after LRST_ACK", link,
                  static_cast<unsigned long long>(req->sent));
    }
    wait_host(env, first);
    for (const HostReqPtr& req : first)
      expect_answer(env, req, req->write ? kMsgHwrAck : kMsgHrdData, "first host request after reset");
  }
  host_traffic(env, 60, lines);
  env.run(3000);
  host_finish(env);
}

// Answers on the master for nothing outstanding, and other opcodes on hreq,
// are dropped without an hcmp message and without disturbing later traffic
TOP_TEST(top_host_stray_answers, 200000) {
  env.start();
  env.gmem.stray_b(0);
  env.gmem.stray_b(9);
  env.gmem.stray_r(5);
  env.gmem.stray_r(63);
  for (auto& agent : env.host) {
    agent->junk(kMsgHrdData);
    agent->junk(kMsgRd);
    agent->junk(0);
  }
  env.run_until([&] { return env.gmem.strays_taken == 4; }, 2000, "the stray answers taken");
  env.run_until([&] { return host_idle(env); }, 2000, "the other opcodes sent");
  env.run(200);
  for (auto& agent : env.host)
    if (agent->credits() != agent->granted())
      env.error("%d of %d hreq credits back after other opcodes were dropped", agent->credits(), agent->granted());

  // Strays among live traffic
  busy_memory(env);
  const std::vector<uint64_t> lines = host_lines(12, kHostRegion + 0xB00);
  host_traffic(env, 50, lines);
  for (int round = 0; round < 40; ++round) {
    env.run(100);
    int id = 1 + static_cast<int>(env.rng.below(63));
    if (!env.gmem.read_id_busy(id)) env.gmem.stray_r(id);
    env.gmem.stray_b(1 + static_cast<int>(env.rng.below(63)));
  }
  host_finish(env);
  env.note("%llu stray answers taken", static_cast<unsigned long long>(env.gmem.strays_taken));
}

// Each stray answer on the master is reported exactly once, and nothing
// more arrives after the clear
TOP_TEST(top_host_stray_reports, 100000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  ctrl.expect(BTH_ERR_STATUS, ~0u, 0, "ERR_STATUS before any stray");
  ctrl.expect(BTH_IRQ_STATUS, ~0u, 0, "IRQ_STATUS before any stray");
  ctrl.write(BTH_IRQ_MASK, BTH_IRQ_ERROR);
  bool quiet = true;
  env.per_cycle.push_back([&] {
    if (quiet && env.pins.irq) {
      env.error("bth_irq high with no stray answer since the last clear");
      quiet = false;
    }
  });

  // A B with no write outstanding, then an R of a free ID
  send_strays(env, quiet, {0}, {});
  check_stray_reports(env, quiet, BTH_ERR_CAPTURED, "one stray B");
  send_strays(env, quiet, {}, {5});
  check_stray_reports(env, quiet, BTH_ERR_CAPTURED, "one stray R");

  // A B and an R shown in one cycle
  const bool together = send_strays(env, quiet, {9}, {63});
  env.note("the stray B and R were taken in %s", together ? "one cycle" : "different cycles");
  check_stray_reports(env, quiet, BTH_ERR_CAPTURED | BTH_ERR_MORE, "a stray B and R together");

  // Single strays among host traffic, all answered OKAY. Reads use IDs 1 to
  // 63 and writes ID 0, so an R of ID 0 or a B of another ID is a stray
  // whatever is outstanding.
  busy_memory(env);
  host_traffic(env, 50, host_lines(12, kHostRegion + 0x1200));
  int busy_rounds = 0;
  for (int round = 0; round < 6; ++round) {
    env.run(200 + env.rng.below(300));
    if (env.gmem.outstanding() > 0) ++busy_rounds;
    if (round % 2) {
      send_strays(env, quiet, {}, {0});
      check_stray_reports(env, quiet, BTH_ERR_CAPTURED, "stray R among host traffic");
    } else {
      send_strays(env, quiet, {1 + static_cast<int>(env.rng.below(63))}, {});
      check_stray_reports(env, quiet, BTH_ERR_CAPTURED, "stray B among host traffic");
    }
  }
  host_finish(env);
  if (busy_rounds == 0) env.error("no stray was sent with host transactions outstanding on the master");
  ctrl.expect(BTH_ERR_STATUS, ~0u, 0, "ERR_STATUS after the host traffic");
  env.note("%d of 6 strays sent with host transactions outstanding", busy_rounds);
}

// An LRST_ACK left over from the handshake before a reset is never taken:
// a repeat of the last one while the bridge initialises, and the one of a
// handshake that a reset cut short, sent at the end of the answer bound
TOP_TEST(top_host_lrst_replay, 200000) {
  env.start();
  busy_memory(env);
  const std::vector<uint64_t> lines = host_lines(12, kHostRegion + 0xD00);
  TrafficConfig config;
  for (int index = 0; index < 32; ++index) config.lines.push_back(0x240000 + env.rng.below(1024));
  Traffic traffic(env, config);
  env.per_cycle.push_back([&traffic] { traffic.tick(); });
  host_traffic(env, 40, lines);
  for (int mode = 1; mode <= 2; ++mode) {
    env.run(3000);
    uint64_t stale_before = 0;
    uint64_t cut_before = 0;
    for (auto& agent : env.home) {
      stale_before += agent->stale_acks_sent;
      cut_before += agent->cut_acks_sent;
      agent->config.stale_ack = mode == 1;
      agent->config.lrst_ack_delay = mode == 1 ? 300 : kLrstAnswerBound;
    }
    env.note("reset, then %s", mode == 1 ? "a stale LRST_ACK during initialisation"
                                         : "a reset one cycle after the new LRST, whose LRST_ACK comes at the bound");

    host_stop(env);
    for (auto& agent : env.host) agent->drop_queue();
    env.assert_reset();
    env.run(3);
    if (mode == 2) {
      env.release_reset();
      env.run_until(
          [&] {
            for (auto& agent : env.home)
              if (!agent->handshake_open()) return false;
            return true;
          },
          kInitCycles + 200, "LRST at every home");
      env.run(1);
      env.assert_reset();
      env.run(3);
    }

    // Loads that miss wait for the rd credits of the handshake, so a taken
    // stale acknowledgement would let an RD out before the real one
    std::vector<TxnPtr> loads;
    for (int index = 0; index < 8; ++index)
      loads.push_back(
          env.load(index % kPorts, (0x260000 + static_cast<uint64_t>(mode) * 0x100 + index) * kLineBytes, 64, 1));
    env.release_reset();
    env.run_until([&] { return env.links_up(); }, kInitCycles + 2000, "link reset handshake after reset");
    env.wait_all(loads, 20000);
    uint64_t stale = 0;
    uint64_t cut = 0;
    for (auto& agent : env.home) {
      stale += agent->stale_acks_sent;
      cut += agent->cut_acks_sent;
      agent->config.stale_ack = false;
      agent->config.lrst_ack_delay = 16;
    }
    const uint64_t expected = static_cast<uint64_t>(kLinks);
    if (mode == 1 && stale - stale_before != expected)
      env.error("the homes sent %llu repeated LRST_ACKs, expected %llu",
                static_cast<unsigned long long>(stale - stale_before), static_cast<unsigned long long>(expected));
    if (mode == 2 && cut - cut_before != expected)
      env.error("the homes sent %llu LRST_ACKs of the cut handshake, expected %llu",
                static_cast<unsigned long long>(cut - cut_before), static_cast<unsigned long long>(expected));
    host_traffic(env, 40, lines);
  }
  env.run(3000);
  traffic.stop();
  host_finish(env);
  env.wait_idle(400000);
  env.wait(env.release(0, true), 100000);
  env.wait_idle(100000);
}

// Host reads and writes against a memory that never stalls
TOP_TEST(top_perf_host_throughput, 200000) {
  env.start();
  GmemConfig& memory = env.gmem.config;
  memory.min_latency = 8;
  memory.max_latency = 8;
  memory.reorder = false;
  for (auto& agent : env.home) agent->config.hcmp_credits = 128;
  std::vector<uint64_t> lines;
  for (int index = 0; index < 8192; ++index) lines.push_back(kHostRegion + 0x10000 + static_cast<uint64_t>(index));
  host_traffic(env, 100, lines, 50);
  for (auto& agent : env.host) agent->config.full_mask_pct = 100;

  // With two links, one offers a read and the other a write in every cycle
  if (kLinks > 1) {
    env.host[0]->config.read_pct = 100;
    env.host[1]->config.read_pct = 0;
  }
  env.run(1000);
  const uint64_t reads_before = env.gmem.ar_count;
  const uint64_t writes_before = env.gmem.aw_count;
  const Cycle window = 4000;
  env.run(window);
  const double reads = static_cast<double>(env.gmem.ar_count - reads_before) / static_cast<double>(window);
  const double writes = static_cast<double>(env.gmem.aw_count - writes_before) / static_cast<double>(window);
  uint64_t offered = 0;
  for (const auto& agent : env.host) offered += agent->reads_sent + agent->writes_sent;
  env.note("host reads per cycle %.3f, writes per cycle %.3f", reads, writes);
  if (kLinks > 1) {
    env.figure("host reads per cycle", reads, "lines", ">= 1.0", reads >= 0.995);
    env.figure("host writes per cycle", writes, "lines", ">= 1.0", writes >= 0.995);
  } else {
    // One link offers one host request per cycle, reads and writes together
    env.figure("host requests per cycle on one link", reads + writes, "lines", ">= 1.0", reads + writes >= 0.995);
  }
  env.note("%llu host requests offered", static_cast<unsigned long long>(offered));
  host_finish(env);
}

// Host access beside random GPU traffic on the same links
TOP_TEST(top_host_with_gpu, 400000) {
  env.start();
  busy_memory(env);
  TrafficConfig config;
  for (int index = 0; index < 96; ++index) config.lines.push_back(0x200000 + env.rng.below(4096));
  config.sys_load_pct = 6;
  config.sys_store_pct = 6;
  Traffic traffic(env, config);
  env.per_cycle.push_back([&traffic] { traffic.tick(); });
  const std::vector<uint64_t> lines = host_lines(24, kHostRegion + 0xE00);
  env.gmem.config.error_lines[lines[3]] = kRespSlverr;
  host_traffic(env, 40, lines);
  env.run(20000);
  traffic.stop();
  host_finish(env);
  env.wait_idle(400000);
  env.wait(env.release(0, true), 100000);
  env.wait_idle(100000);
  env.note("%llu GPU requests, %llu scope operations", static_cast<unsigned long long>(traffic.issued),
           static_cast<unsigned long long>(traffic.ops));
}

}  // namespace tb
