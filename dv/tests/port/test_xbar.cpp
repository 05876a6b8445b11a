// Port-side crossbar test: random requests and responses with random
// backpressure, each checked to arrive once, unchanged, and at the
// destination it names. Responses keep their order per source and
// destination, and requests per port, slice and home link, where a load may
// pass older loads of the other link.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_xbar.h"
#include "verilated.h"

namespace {

#ifdef TB_SMALL
constexpr int kPorts = 2;
constexpr int kSlices = 1;
#else
constexpr int kPorts = 4;
constexpr int kSlices = 2;
#endif
constexpr int kReqBits = 646;  // port_slice_req_t
constexpr int kRspBits = 523;  // slice_port_rsp_t
constexpr int kRspPortLsb = 521;  // requester.port, the top bits of the response
constexpr int kReqPortLsb = 7;  // requester.port, above the 7-bit slot at the bottom of the request
constexpr int kReqSliceBits = 1;
constexpr int kReqOpLsb = 644;  // op, the top two bits of the request
constexpr int kReqLoadClearLsb = 9;  // atom_offset, atom_wide, atom_op and data, above requester
constexpr int kReqLoadClearBits = 523;
constexpr int kReqMaskLsb = 532;  // byte mask, above data
constexpr int kReqMaskBits = 64;
// Home link under the reset map, which interleaves the sockets on line bit 6
constexpr int kReqLinkBit = 596 + 6;  // line_addr sits above the mask
#ifdef TB_SMALL
constexpr bool kTwoLinks = false;
#else
constexpr bool kTwoLinks = true;
#endif

using Bits = std::vector<uint32_t>;

bool is_load(const Bits& request) { return ((request[kReqOpLsb / 32] >> (kReqOpLsb % 32)) & 3u) == 0; }

bool home_link(const Bits& request) {
  return kTwoLinks && ((request[kReqLinkBit / 32] >> (kReqLinkBit % 32)) & 1u);
}

int g_errors = 0;
uint64_t g_cycle = 0;

void fail(const char* text) {
  std::fprintf(stderr, "ERROR cycle %llu: %s\n", static_cast<unsigned long long>(g_cycle), text);
  if (++g_errors >= 10) std::exit(1);
}

template <std::size_t Words>
void put(VlWide<Words>& port, int lsb, const Bits& value, int width) {
  for (int bit = 0; bit < width; ++bit) {
    int target = lsb + bit;
    uint32_t mask = 1u << (target % 32);
    if ((value[bit / 32] >> (bit % 32)) & 1) port[target / 32] |= mask;
    else port[target / 32] &= ~mask;
  }
}

template <std::size_t Words>
Bits get(const VlWide<Words>& port, int lsb, int width) {
  Bits value((width + 31) / 32, 0);
  for (int bit = 0; bit < width; ++bit) {
    int source = lsb + bit;
    if ((port[source / 32] >> (source % 32)) & 1) value[bit / 32] |= 1u << (bit % 32);
  }
  return value;
}

struct Source {
  bool valid = false;
  Bits payload;
  int destination = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  uint64_t cycles = 200000;
  for (int arg = 1; arg < argc; ++arg) {
    if (std::strncmp(argv[arg], "+seed=", 6) == 0) seed = std::strtoull(argv[arg] + 6, nullptr, 0);
    if (std::strncmp(argv[arg], "+cycles=", 8) == 0) cycles = std::strtoull(argv[arg] + 8, nullptr, 0);
  }
  std::mt19937_64 random(seed);
  auto chance = [&](unsigned percent) { return random() % 100 < percent; };
  auto bits = [&](int width) {
    Bits value((width + 31) / 32);
    for (auto& word : value) word = static_cast<uint32_t>(random());
    if (width % 32) value.back() &= (1u << (width % 32)) - 1u;
    return value;
  };

  auto top = std::make_unique<Vtb_xbar>();
  std::vector<Source> req_source(kPorts), rsp_source(kSlices);
  // Expected arrivals per (source, destination), oldest first
  std::vector<std::vector<std::deque<Bits>>> req_expect(kPorts, std::vector<std::deque<Bits>>(kSlices));
  std::vector<std::vector<std::deque<Bits>>> rsp_expect(kSlices, std::vector<std::deque<Bits>>(kPorts));
  uint64_t sent = 0, received = 0;
  unsigned valid_percent = 70, ready_percent = 70;

  top->port_xbar_req_valid = 0;
  top->slice_xbar_rsp_valid = 0;
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  top->rst_n = 0;
  top->eval();
  for (int cycle = 0; cycle < 4; ++cycle) {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  }
  top->rst_n = 1;

  for (g_cycle = 0; g_cycle < cycles; ++g_cycle) {
    if (g_cycle % 5000 == 0) {
      valid_percent = 10 + random() % 91;
      ready_percent = 10 + random() % 91;
    }
    bool draining = g_cycle + 200 > cycles;

    // Sources hold valid and payload until taken
    uint32_t req_valid = 0;
    for (int port = 0; port < kPorts; ++port) {
      Source& source = req_source[port];
      if (!source.valid && !draining && chance(valid_percent)) {
        source.valid = true;
        source.payload = bits(kReqBits);
        // A port names itself in requester.port
        source.payload[kReqPortLsb / 32] &= ~(3u << (kReqPortLsb % 32));
        source.payload[kReqPortLsb / 32] |= static_cast<uint32_t>(port) << (kReqPortLsb % 32);
        // A load carries no data or atomic fields, and its bytes are one run
        if (is_load(source.payload)) {
          for (int bit = kReqLoadClearLsb; bit < kReqLoadClearLsb + kReqLoadClearBits; ++bit)
            source.payload[bit / 32] &= ~(1u << (bit % 32));
          const int first = static_cast<int>(random() % kReqMaskBits);
          const int last = first + static_cast<int>(random() % (kReqMaskBits - first));
          for (int byte = 0; byte < kReqMaskBits; ++byte) {
            const int bit = kReqMaskLsb + byte;
            if (byte >= first && byte <= last) source.payload[bit / 32] |= 1u << (bit % 32);
            else source.payload[bit / 32] &= ~(1u << (bit % 32));
          }
        }
        source.destination = static_cast<int>(random() % kSlices);
      }
      if (source.valid) {
        req_valid |= 1u << port;
        put(top->port_xbar_req, port * kReqBits, source.payload, kReqBits);
        top->port_xbar_req_slice = (top->port_xbar_req_slice & ~(1u << (port * kReqSliceBits)))
            | (static_cast<uint32_t>(source.destination) << (port * kReqSliceBits));
      }
    }
    top->port_xbar_req_valid = req_valid;
    uint32_t rsp_valid = 0;
    for (int slice = 0; slice < kSlices; ++slice) {
      Source& source = rsp_source[slice];
      if (!source.valid && !draining && chance(valid_percent)) {
        source.valid = true;
        source.payload = bits(kRspBits);
        source.destination = static_cast<int>(random() % kPorts);
        int offset = kRspPortLsb;
        source.payload[offset / 32] &= ~(3u << (offset % 32));
        source.payload[offset / 32] |= static_cast<uint32_t>(source.destination) << (offset % 32);
      }
      if (source.valid) {
        rsp_valid |= 1u << slice;
        put(top->slice_xbar_rsp, slice * kRspBits, source.payload, kRspBits);
      }
    }
    top->slice_xbar_rsp_valid = rsp_valid;
    top->slice_xbar_req_ready = 0;
    for (int slice = 0; slice < kSlices; ++slice)
      if (draining || chance(ready_percent)) top->slice_xbar_req_ready |= 1u << slice;
    top->port_xbar_rsp_ready = 0;
    for (int port = 0; port < kPorts; ++port)
      if (draining || chance(ready_percent)) top->port_xbar_rsp_ready |= 1u << port;

    top->clk = 0;
    top->eval();

    // Handshakes of this edge
    for (int port = 0; port < kPorts; ++port) {
      if ((top->port_xbar_req_valid >> port & 1) && (top->xbar_port_req_ready >> port & 1)) {
        req_expect[port][req_source[port].destination].push_back(req_source[port].payload);
        req_source[port].valid = false;
        sent++;
      }
    }
    for (int slice = 0; slice < kSlices; ++slice) {
      if ((top->xbar_slice_req_valid >> slice & 1) && (top->slice_xbar_req_ready >> slice & 1)) {
        Bits got = get(top->xbar_slice_req, slice * kReqBits, kReqBits);
        bool found = false;
        for (int port = 0; port < kPorts && !found; ++port) {
          auto& queue = req_expect[port][slice];
          size_t index = 0;
          while (index < queue.size() && home_link(queue[index]) != home_link(got)) ++index;
          if (index == queue.size() || queue[index] != got) continue;
          bool passes_loads_only = true;
          for (size_t older = 0; older < index; ++older)
            passes_loads_only = passes_loads_only && is_load(queue[older]) && is_load(got);
          if (!passes_loads_only) fail("a request passed an older request that is not a load");
          queue.erase(queue.begin() + static_cast<long>(index));
          found = true;
        }
        if (!found) fail("a slice got a request that is not the oldest of its link from any port toward it");
        received++;
      }
    }
    for (int slice = 0; slice < kSlices; ++slice) {
      if ((top->slice_xbar_rsp_valid >> slice & 1) && (top->xbar_slice_rsp_ready >> slice & 1)) {
        rsp_expect[slice][rsp_source[slice].destination].push_back(rsp_source[slice].payload);
        rsp_source[slice].valid = false;
        sent++;
      }
    }
    for (int port = 0; port < kPorts; ++port) {
      if ((top->xbar_port_rsp_valid >> port & 1) && (top->port_xbar_rsp_ready >> port & 1)) {
        Bits got = get(top->xbar_port_rsp, port * kRspBits, kRspBits);
        bool found = false;
        for (int slice = 0; slice < kSlices && !found; ++slice) {
          auto& queue = rsp_expect[slice][port];
          if (!queue.empty() && queue.front() == got) {
            queue.pop_front();
            found = true;
          }
        }
        if (!found) fail("a port got a response that is not the oldest of any slice toward it");
        received++;
      }
    }

    top->clk = 1;
    top->eval();
  }

  for (auto& row : req_expect)
    for (auto& queue : row)
      if (!queue.empty()) fail("a request was lost");
  for (auto& row : rsp_expect)
    for (auto& queue : row)
      if (!queue.empty()) fail("a response was lost");
  top->final();
  std::printf("crossbars: %llu sent, %llu received in %llu cycles\n",
              static_cast<unsigned long long>(sent), static_cast<unsigned long long>(received),
              static_cast<unsigned long long>(g_cycle));
  if (g_errors || sent != received || sent == 0) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
