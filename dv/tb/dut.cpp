// Port copy between the pin bundles and the Verilated bth_top
#include "dut.h"

#include <cstdio>

#include "Vbth_top.h"
#include "bits.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_fst_c.h"
#endif
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

namespace {

template <typename T>
void write_msg(T& signal, int index, const LinkMsg& msg) {
  const int base = index * kMsgBits;
  set_field(signal, base + kMsgAtomOffsetLsb, 6, msg.atom_offset);
  set_field(signal, base + kMsgAtomWideLsb, 1, msg.atom_wide);
  set_field(signal, base + kMsgAtomOpLsb, 4, msg.atom_op);
  set_field(signal, base + kMsgCtxLsb, 4, msg.ctx);
  set_field(signal, base + kMsgPoisonLsb, 1, msg.poison);
  set_bytes(signal, base + kMsgDataLsb, msg.data, kLineBytes);
  set_field(signal, base + kMsgMaskLsb, 64, msg.mask);
  set_field(signal, base + kMsgLineAddrLsb, 42, msg.line_addr);
  set_field(signal, base + kMsgTagLsb, 8, msg.tag);
  set_field(signal, base + kMsgOpLsb, 4, msg.op);
}

template <typename T>
void read_msg(const T& signal, int index, LinkMsg& msg) {
  const int base = index * kMsgBits;
  msg.atom_offset = static_cast<int>(get_field(signal, base + kMsgAtomOffsetLsb, 6));
  msg.atom_wide = get_field(signal, base + kMsgAtomWideLsb, 1) != 0;
  msg.atom_op = static_cast<int>(get_field(signal, base + kMsgAtomOpLsb, 4));
  msg.ctx = static_cast<int>(get_field(signal, base + kMsgCtxLsb, 4));
  msg.poison = get_field(signal, base + kMsgPoisonLsb, 1) != 0;
  get_bytes(signal, base + kMsgDataLsb, msg.data, kLineBytes);
  msg.mask = get_field(signal, base + kMsgMaskLsb, 64);
  msg.line_addr = get_field(signal, base + kMsgLineAddrLsb, 42);
  msg.tag = static_cast<int>(get_field(signal, base + kMsgTagLsb, 8));
  msg.op = static_cast<int>(get_field(signal, base + kMsgOpLsb, 4));
}

template <typename Top>
void write_ax_aw(Top& top, int port, const AxPins& ax) {
  set_field(top.gpu_bth_awvalid, port, 1, ax.valid);
  set_field(top.gpu_bth_awid, port * 8, 8, ax.id);
  set_field(top.gpu_bth_awaddr, port * 48, 48, ax.addr);
  set_field(top.gpu_bth_awlen, port * 8, 8, ax.len);
  set_field(top.gpu_bth_awsize, port * 3, 3, ax.size);
  set_field(top.gpu_bth_awburst, port * 2, 2, ax.burst);
  set_field(top.gpu_bth_awlock, port, 1, ax.lock);
  set_field(top.gpu_bth_awcache, port * 4, 4, ax.cache);
  set_field(top.gpu_bth_awprot, port * 3, 3, ax.prot);
  set_field(top.gpu_bth_awqos, port * 4, 4, ax.qos);
  set_field(top.gpu_bth_awuser, port * 10, 10, ax.user);
}

template <typename Top>
void write_ax_ar(Top& top, int port, const AxPins& ax) {
  set_field(top.gpu_bth_arvalid, port, 1, ax.valid);
  set_field(top.gpu_bth_arid, port * 8, 8, ax.id);
  set_field(top.gpu_bth_araddr, port * 48, 48, ax.addr);
  set_field(top.gpu_bth_arlen, port * 8, 8, ax.len);
  set_field(top.gpu_bth_arsize, port * 3, 3, ax.size);
  set_field(top.gpu_bth_arburst, port * 2, 2, ax.burst);
  set_field(top.gpu_bth_arlock, port, 1, ax.lock);
  set_field(top.gpu_bth_arcache, port * 4, 4, ax.cache);
  set_field(top.gpu_bth_arprot, port * 3, 3, ax.prot);
  set_field(top.gpu_bth_arqos, port * 4, 4, ax.qos);
  set_field(top.gpu_bth_aruser, port * 10, 10, ax.user);
}

}  // namespace

Dut::Dut(int argc, char** argv) : context_(new VerilatedContext) {
  context_->commandArgs(argc, argv);
  // Assertion failures are counted by the harness, which then ends the run
  context_->fatalOnError(false);
  top_.reset(new Vbth_top(context_.get(), "top"));
#if VM_TRACE
  const char* trace_arg = context_->commandArgsPlusMatch("trace");
  if (trace_arg && trace_arg[0]) {
    context_->traceEverOn(true);
    trace_ = new VerilatedFstC;
    top_->trace(trace_, 99);
    const char* dir = std::getenv("TEST_DIR");
    const std::string path = std::string(dir ? dir : ".") + "/wave.fst";
    trace_->open(path.c_str());
  }
#endif
  // Power comes up with reset released, so that asserting it is an edge
  top_->clk = 0;
  top_->rst_n = 1;
  top_->eval();
}

Dut::~Dut() {
#if VM_TRACE
  delete trace_;
#endif
}

bool Dut::assertion_failed() const { return context_->gotError(); }

void Dut::clear_assertion() { context_->gotError(false); }

void Dut::write_inputs(const Pins& pins) {
  Vbth_top& top = *top_;
  top.rst_n = pins.rst_n;
  for (int port = 0; port < kPorts; ++port) {
    const GpuPins& gpu = pins.gpu[port];
    write_ax_aw(top, port, gpu.aw);
    write_ax_ar(top, port, gpu.ar);
    set_field(top.gpu_bth_wvalid, port, 1, gpu.w.valid);
    set_bytes(top.gpu_bth_wdata, port * 256, gpu.w.data, kBeatBytes);
    set_field(top.gpu_bth_wstrb, port * 32, 32, gpu.w.strb);
    set_field(top.gpu_bth_wlast, port, 1, gpu.w.last);
    set_field(top.gpu_bth_bready, port, 1, gpu.bready);
    set_field(top.gpu_bth_rready, port, 1, gpu.rready);
  }
  for (int link = 0; link < kLinks; ++link) {
    const LinkPins& pinset = pins.link[link];
    set_field(top.link_bth_rd_credit, link, 1, pinset.rd_credit);
    set_field(top.link_bth_wr_credit, link, 1, pinset.wr_credit);
    set_field(top.link_bth_hcmp_credit, link, 1, pinset.hcmp_credit);
    set_field(top.link_bth_cmp_valid, link, 1, pinset.cmp_valid);
    write_msg(top.link_bth_cmp_msg, link, pinset.cmp);
    set_field(top.link_bth_hreq_valid, link, 1, pinset.hreq_valid);
    write_msg(top.link_bth_hreq_msg, link, pinset.hreq);
  }
  top.sop_bth_valid = pins.sop.valid;
  top.sop_bth_op = pack_scope_op(pins.sop.op);
  top.sop_bth_cmpl_ready = pins.sop.cmpl_ready;

  top.apb_bth_psel = pins.apb.psel;
  top.apb_bth_penable = pins.apb.penable;
  top.apb_bth_pwrite = pins.apb.pwrite;
  top.apb_bth_paddr = pins.apb.paddr;
  top.apb_bth_pwdata = pins.apb.pwdata;
  top.apb_bth_pstrb = pins.apb.pstrb;
  top.apb_bth_pprot = pins.apb.pprot;

  // Host-access master, answered by the GPU-memory model
  const GmemPins& gmem = pins.gmem;
  top.gmem_bth_awready = gmem.awready;
  top.gmem_bth_wready = gmem.wready;
  top.gmem_bth_arready = gmem.arready;
  top.gmem_bth_bvalid = gmem.bvalid;
  top.gmem_bth_bid = gmem.bid;
  top.gmem_bth_bresp = gmem.bresp;
  top.gmem_bth_rvalid = gmem.rvalid;
  top.gmem_bth_rid = gmem.rid;
  top.gmem_bth_rresp = gmem.rresp;
  top.gmem_bth_rlast = gmem.rlast;
  set_bytes(top.gmem_bth_rdata, 0, gmem.rdata, kGmemBytes);
}

void Dut::read_outputs(Pins& pins) {
  const Vbth_top& top = *top_;
  for (int port = 0; port < kPorts; ++port) {
    GpuPins& gpu = pins.gpu[port];
    gpu.awready = get_field(top.bth_gpu_awready, port, 1);
    gpu.wready = get_field(top.bth_gpu_wready, port, 1);
    gpu.arready = get_field(top.bth_gpu_arready, port, 1);
    gpu.b.valid = get_field(top.bth_gpu_bvalid, port, 1);
    gpu.b.id = static_cast<int>(get_field(top.bth_gpu_bid, port * 8, 8));
    gpu.b.resp = static_cast<int>(get_field(top.bth_gpu_bresp, port * 2, 2));
    gpu.r.valid = get_field(top.bth_gpu_rvalid, port, 1);
    gpu.r.id = static_cast<int>(get_field(top.bth_gpu_rid, port * 8, 8));
    gpu.r.resp = static_cast<int>(get_field(top.bth_gpu_rresp, port * 2, 2));
    gpu.r.last = get_field(top.bth_gpu_rlast, port, 1);
    get_bytes(top.bth_gpu_rdata, port * 256, gpu.r.data, kBeatBytes);
  }
  for (int link = 0; link < kLinks; ++link) {
    LinkPins& pinset = pins.link[link];
    pinset.rd_valid = get_field(top.bth_link_rd_valid, link, 1);
    pinset.wr_valid = get_field(top.bth_link_wr_valid, link, 1);
    pinset.hcmp_valid = get_field(top.bth_link_hcmp_valid, link, 1);
    if (pinset.rd_valid) read_msg(top.bth_link_rd_msg, link, pinset.rd);
    if (pinset.wr_valid) read_msg(top.bth_link_wr_msg, link, pinset.wr);
    if (pinset.hcmp_valid) read_msg(top.bth_link_hcmp_msg, link, pinset.hcmp);
    pinset.cmp_credit = get_field(top.bth_link_cmp_credit, link, 1);
    pinset.hreq_credit = get_field(top.bth_link_hreq_credit, link, 1);
  }
  pins.sop.ready = top.bth_sop_ready;
  pins.sop.cmpl_valid = top.bth_sop_cmpl_valid;
  pins.sop.cmpl = unpack_cmpl(static_cast<uint32_t>(top.bth_sop_cmpl));

  pins.apb.pready = top.bth_apb_pready;
  pins.apb.prdata = top.bth_apb_prdata;
  pins.apb.pslverr = top.bth_apb_pslverr;

  GmemPins& gmem = pins.gmem;
  gmem.aw.valid = top.bth_gmem_awvalid;
  gmem.aw.id = top.bth_gmem_awid;
  gmem.aw.addr = top.bth_gmem_awaddr;
  gmem.aw.len = top.bth_gmem_awlen;
  gmem.aw.size = top.bth_gmem_awsize;
  gmem.aw.burst = top.bth_gmem_awburst;
  gmem.aw.lock = top.bth_gmem_awlock;
  gmem.aw.cache = top.bth_gmem_awcache;
  gmem.aw.prot = top.bth_gmem_awprot;
  gmem.aw.qos = top.bth_gmem_awqos;
  gmem.ar.valid = top.bth_gmem_arvalid;
  gmem.ar.id = top.bth_gmem_arid;
  gmem.ar.addr = top.bth_gmem_araddr;
  gmem.ar.len = top.bth_gmem_arlen;
  gmem.ar.size = top.bth_gmem_arsize;
  gmem.ar.burst = top.bth_gmem_arburst;
  gmem.ar.lock = top.bth_gmem_arlock;
  gmem.ar.cache = top.bth_gmem_arcache;
  gmem.ar.prot = top.bth_gmem_arprot;
  gmem.ar.qos = top.bth_gmem_arqos;
  gmem.wvalid = top.bth_gmem_wvalid;
  get_bytes(top.bth_gmem_wdata, 0, gmem.wdata, kGmemBytes);
  gmem.wstrb = top.bth_gmem_wstrb;
  gmem.wlast = top.bth_gmem_wlast;
  gmem.bready = top.bth_gmem_bready;
  gmem.rready = top.bth_gmem_rready;
  pins.irq = top.bth_irq;
}

void Dut::eval_low() {
  top_->clk = 0;
  top_->eval();
#if VM_TRACE
  if (trace_) trace_->dump(time_);
#endif
  ++time_;
}

void Dut::eval_high() {
  top_->clk = 1;
  top_->eval();
#if VM_TRACE
  if (trace_) trace_->dump(time_);
#endif
  ++time_;
}

void Dut::finish() {
  top_->final();
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
#if VM_TRACE
  if (trace_) trace_->close();
#endif
}

}  // namespace tb
