// Gate-level run of the small build from unknown values: reset, then a load, a store and a load

`timescale 1ps / 1ps

module bth_gls_tb;
  import bth_pkg::*;

  localparam int unsigned NUM_PORTS = BUILD_PORTS;
  localparam int unsigned NUM_LINKS = BUILD_LINKS;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned INIT_CYCLES = 512;
  localparam int unsigned RUN_CYCLES = INIT_CYCLES + 400;
  localparam int unsigned ACK_DELAY = 8;
  localparam int unsigned HOME_CREDITS = 8;

  logic                                          clk = 1'b0;
  logic                                          rst_n = 1'b0;

  logic       [NUM_PORTS-1:0][   AXI_ID_W-1:0] gpu_bth_awid = '0;
  logic       [NUM_PORTS-1:0][     ADDR_W-1:0] gpu_bth_awaddr = '0;
  logic       [NUM_PORTS-1:0][  AXI_LEN_W-1:0] gpu_bth_awlen = '0;
  logic       [NUM_PORTS-1:0][ AXI_SIZE_W-1:0] gpu_bth_awsize = '0;
  logic       [NUM_PORTS-1:0][AXI_BURST_W-1:0] gpu_bth_awburst = '0;
  logic       [NUM_PORTS-1:0]                  gpu_bth_awlock = '0;
  logic       [NUM_PORTS-1:0][            3:0] gpu_bth_awcache = '0;
  logic       [NUM_PORTS-1:0][            2:0] gpu_bth_awprot = '0;
  logic       [NUM_PORTS-1:0][            3:0] gpu_bth_awqos = '0;
  axi_user_t  [NUM_PORTS-1:0]                  gpu_bth_awuser = '0;
  logic       [NUM_PORTS-1:0]                  gpu_bth_awvalid = '0;
  logic       [NUM_PORTS-1:0]                  bth_gpu_awready;
  logic       [NUM_PORTS-1:0][ AXI_DATA_W-1:0] gpu_bth_wdata = '0;
  logic       [NUM_PORTS-1:0][ AXI_STRB_W-1:0] gpu_bth_wstrb = '0;
  logic       [NUM_PORTS-1:0]                  gpu_bth_wlast = '0;
  logic       [NUM_PORTS-1:0]                  gpu_bth_wvalid = '0;
  logic       [NUM_PORTS-1:0]                  bth_gpu_wready;
  logic       [NUM_PORTS-1:0][   AXI_ID_W-1:0] bth_gpu_bid;
  logic       [NUM_PORTS-1:0][ AXI_RESP_W-1:0] bth_gpu_bresp;
  logic       [NUM_PORTS-1:0]                  bth_gpu_bvalid;
  logic       [NUM_PORTS-1:0]                  gpu_bth_bready = '1;
  logic       [NUM_PORTS-1:0][   AXI_ID_W-1:0] gpu_bth_arid = '0;
  logic       [NUM_PORTS-1:0][     ADDR_W-1:0] gpu_bth_araddr = '0;
  logic       [NUM_PORTS-1:0][  AXI_LEN_W-1:0] gpu_bth_arlen = '0;
  logic       [NUM_PORTS-1:0][ AXI_SIZE_W-1:0] gpu_bth_arsize = '0;
  logic       [NUM_PORTS-1:0][AXI_BURST_W-1:0] gpu_bth_arburst = '0;
  logic       [NUM_PORTS-1:0]                  gpu_bth_arlock = '0;
  logic       [NUM_PORTS-1:0][            3:0] gpu_bth_arcache = '0;
  logic       [NUM_PORTS-1:0][            2:0] gpu_bth_arprot = '0;
  logic       [NUM_PORTS-1:0][            3:0] gpu_bth_arqos = '0;
  axi_user_t  [NUM_PORTS-1:0]                  gpu_bth_aruser = '0;
  logic       [NUM_PORTS-1:0]                  gpu_bth_arvalid = '0;
  logic       [NUM_PORTS-1:0]                  bth_gpu_arready;
  logic       [NUM_PORTS-1:0][   AXI_ID_W-1:0] bth_gpu_rid;
  logic       [NUM_PORTS-1:0][ AXI_DATA_W-1:0] bth_gpu_rdata;
  logic       [NUM_PORTS-1:0][ AXI_RESP_W-1:0] bth_gpu_rresp;
  logic       [NUM_PORTS-1:0]                  bth_gpu_rlast;
  logic       [NUM_PORTS-1:0]                  bth_gpu_rvalid;
  logic       [NUM_PORTS-1:0]                  gpu_bth_rready = '1;

  logic                                        sop_bth_valid = 1'b0;
  scope_op_t                                   sop_bth_op = '0;
  logic                                        bth_sop_ready;
  logic                                        bth_sop_cmpl_valid;
  cmpl_t                                       bth_sop_cmpl;
  logic                                        sop_bth_cmpl_ready = 1'b1;

  logic       [NUM_LINKS-1:0]                  bth_link_rd_valid;
  link_msg_t  [NUM_LINKS-1:0]                  bth_link_rd_msg;
  logic       [NUM_LINKS-1:0]                  bth_link_wr_valid;
  link_msg_t  [NUM_LINKS-1:0]                  bth_link_wr_msg;
  logic       [NUM_LINKS-1:0]                  bth_link_hcmp_valid;
  link_msg_t  [NUM_LINKS-1:0]                  bth_link_hcmp_msg;
  logic       [NUM_LINKS-1:0]                  link_bth_rd_credit = '0;
  logic       [NUM_LINKS-1:0]                  link_bth_wr_credit = '0;
  logic       [NUM_LINKS-1:0]                  link_bth_hcmp_credit = '0;
  logic       [NUM_LINKS-1:0]                  link_bth_cmp_valid = '0;
  link_msg_t  [NUM_LINKS-1:0]                  link_bth_cmp_msg = '0;
  logic       [NUM_LINKS-1:0]                  link_bth_hreq_valid = '0;
  link_msg_t  [NUM_LINKS-1:0]                  link_bth_hreq_msg = '0;
  logic       [NUM_LINKS-1:0]                  bth_link_cmp_credit;
  logic       [NUM_LINKS-1:0]                  bth_link_hreq_credit;

  logic       [ MEM_ID_W-1:0]                  bth_gmem_awid;
  logic       [   ADDR_W-1:0]                  bth_gmem_awaddr;
  logic       [AXI_LEN_W-1:0]                  bth_gmem_awlen;
  logic       [AXI_SIZE_W-1:0]                 bth_gmem_awsize;
  logic       [AXI_BURST_W-1:0]                bth_gmem_awburst;
  logic                                        bth_gmem_awlock;
  logic       [          3:0]                  bth_gmem_awcache;
  logic       [          2:0]                  bth_gmem_awprot;
  logic       [          3:0]                  bth_gmem_awqos;
  logic                                        bth_gmem_awvalid;
  logic                                        gmem_bth_awready = 1'b1;
  logic       [MEM_DATA_W-1:0]                 bth_gmem_wdata;
  logic       [MEM_STRB_W-1:0]                 bth_gmem_wstrb;
  logic                                        bth_gmem_wlast;
  logic                                        bth_gmem_wvalid;
  logic                                        gmem_bth_wready = 1'b1;
  logic       [ MEM_ID_W-1:0]                  gmem_bth_bid = '0;
  logic       [AXI_RESP_W-1:0]                 gmem_bth_bresp = '0;
  logic                                        gmem_bth_bvalid = 1'b0;
  logic                                        bth_gmem_bready;
  logic       [ MEM_ID_W-1:0]                  bth_gmem_arid;
  logic       [   ADDR_W-1:0]                  bth_gmem_araddr;
  logic       [AXI_LEN_W-1:0]                  bth_gmem_arlen;
  logic       [AXI_SIZE_W-1:0]                 bth_gmem_arsize;
  logic       [AXI_BURST_W-1:0]                bth_gmem_arburst;
  logic                                        bth_gmem_arlock;
  logic       [          3:0]                  bth_gmem_arcache;
  logic       [          2:0]                  bth_gmem_arprot;
  logic       [          3:0]                  bth_gmem_arqos;
  logic                                        bth_gmem_arvalid;
  logic                                        gmem_bth_arready = 1'b1;
  logic       [ MEM_ID_W-1:0]                  gmem_bth_rid = '0;
  logic       [MEM_DATA_W-1:0]                 gmem_bth_rdata = '0;
  logic       [AXI_RESP_W-1:0]                 gmem_bth_rresp = '0;
  logic                                        gmem_bth_rlast = 1'b0;
  logic                                        gmem_bth_rvalid = 1'b0;
  logic                                        bth_gmem_rready;

  logic                                        apb_bth_psel = 1'b0;
  logic                                        apb_bth_penable = 1'b0;
  logic                                        apb_bth_pwrite = 1'b0;
  logic       [APB_ADDR_W-1:0]                 apb_bth_paddr = '0;
  logic       [APB_DATA_W-1:0]                 apb_bth_pwdata = '0;
  logic       [          3:0]                  apb_bth_pstrb = '0;
  logic       [          2:0]                  apb_bth_pprot = '0;
  logic                                        bth_apb_pready;
  logic       [APB_DATA_W-1:0]                 bth_apb_prdata;
  logic                                        bth_apb_pslverr;
  logic                                        bth_irq;

  bth_top dut (
      .clk,
      .rst_n,
      .gpu_bth_awid,
      .gpu_bth_awaddr,
      .gpu_bth_awlen,
      .gpu_bth_awsize,
      .gpu_bth_awburst,
      .gpu_bth_awlock,
      .gpu_bth_awcache,
      .gpu_bth_awprot,
      .gpu_bth_awqos,
      .gpu_bth_awuser,
      .gpu_bth_awvalid,
      .bth_gpu_awready,
      .gpu_bth_wdata,
      .gpu_bth_wstrb,
      .gpu_bth_wlast,
      .gpu_bth_wvalid,
      .bth_gpu_wready,
      .bth_gpu_bid,
      .bth_gpu_bresp,
      .bth_gpu_bvalid,
      .gpu_bth_bready,
      .gpu_bth_arid,
      .gpu_bth_araddr,
      .gpu_bth_arlen,
      .gpu_bth_arsize,
      .gpu_bth_arburst,
      .gpu_bth_arlock,
      .gpu_bth_arcache,
      .gpu_bth_arprot,
      .gpu_bth_arqos,
      .gpu_bth_aruser,
      .gpu_bth_arvalid,
      .bth_gpu_arready,
      .bth_gpu_rid,
      .bth_gpu_rdata,
      .bth_gpu_rresp,
      .bth_gpu_rlast,
      .bth_gpu_rvalid,
      .gpu_bth_rready,
      .sop_bth_valid,
      .sop_bth_op,
      .bth_sop_ready,
      .bth_sop_cmpl_valid,
      .bth_sop_cmpl,
      .sop_bth_cmpl_ready,
      .bth_link_rd_valid,
      .bth_link_rd_msg,
      .bth_link_wr_valid,
      .bth_link_wr_msg,
      .bth_link_hcmp_valid,
      .bth_link_hcmp_msg,
      .link_bth_rd_credit,
      .link_bth_wr_credit,
      .link_bth_hcmp_credit,
      .link_bth_cmp_valid,
      .link_bth_cmp_msg,
      .link_bth_hreq_valid,
      .link_bth_hreq_msg,
      .bth_link_cmp_credit,
      .bth_link_hreq_credit,
      .bth_gmem_awid,
      .bth_gmem_awaddr,
      .bth_gmem_awlen,
      .bth_gmem_awsize,
      .bth_gmem_awburst,
      .bth_gmem_awlock,
      .bth_gmem_awcache,
      .bth_gmem_awprot,
      .bth_gmem_awqos,
      .bth_gmem_awvalid,
      .gmem_bth_awready,
      .bth_gmem_wdata,
      .bth_gmem_wstrb,
      .bth_gmem_wlast,
      .bth_gmem_wvalid,
      .gmem_bth_wready,
      .gmem_bth_bid,
      .gmem_bth_bresp,
      .gmem_bth_bvalid,
      .bth_gmem_bready,
      .bth_gmem_arid,
      .bth_gmem_araddr,
      .bth_gmem_arlen,
      .bth_gmem_arsize,
      .bth_gmem_arburst,
      .bth_gmem_arlock,
      .bth_gmem_arcache,
      .bth_gmem_arprot,
      .bth_gmem_arqos,
      .bth_gmem_arvalid,
      .gmem_bth_arready,
      .gmem_bth_rid,
      .gmem_bth_rdata,
      .gmem_bth_rresp,
      .gmem_bth_rlast,
      .gmem_bth_rvalid,
      .bth_gmem_rready,
      .apb_bth_psel,
      .apb_bth_penable,
      .apb_bth_pwrite,
      .apb_bth_paddr,
      .apb_bth_pwdata,
      .apb_bth_pstrb,
      .apb_bth_pprot,
      .bth_apb_pready,
      .bth_apb_prdata,
      .bth_apb_pslverr,
      .bth_irq
  );

  always #1389 clk = ~clk;

  // Control outputs by name
  // Each is checked bit by bit in every cycle from the end of reset on.
  localparam int unsigned NUM_CONTROLS = 20;
  localparam string CONTROL_NAMES[NUM_CONTROLS] = '{
      "bth_gpu_awready",
      "bth_gpu_wready",
      "bth_gpu_bvalid",
      "bth_gpu_arready",
      "bth_gpu_rvalid",
      "bth_gpu_rlast",
      "bth_sop_ready",
      "bth_sop_cmpl_valid",
      "bth_link_rd_valid",
      "bth_link_wr_valid",
      "bth_link_hcmp_valid",
      "bth_link_cmp_credit",
      "bth_link_hreq_credit",
      "bth_gmem_awvalid",
      "bth_gmem_wvalid",
      "bth_gmem_wlast",
      "bth_gmem_bready",
      "bth_gmem_arvalid",
      "bth_gmem_rready",
      "bth_apb_pready"
  };

  function automatic logic [NUM_PORTS-1:0] control_value(int unsigned index);
    case (index)
      0: return bth_gpu_awready;
      1: return bth_gpu_wready;
      2: return bth_gpu_bvalid;
      3: return bth_gpu_arready;
      4: return bth_gpu_rvalid;
      5: return bth_gpu_rlast;
      6: return NUM_PORTS'(bth_sop_ready);
      7: return NUM_PORTS'(bth_sop_cmpl_valid);
      8: return NUM_PORTS'(bth_link_rd_valid);
      9: return NUM_PORTS'(bth_link_wr_valid);
      10: return NUM_PORTS'(bth_link_hcmp_valid);
      11: return NUM_PORTS'(bth_link_cmp_credit);
      12: return NUM_PORTS'(bth_link_hreq_credit);
      13: return NUM_PORTS'(bth_gmem_awvalid);
      14: return NUM_PORTS'(bth_gmem_wvalid);
      15: return NUM_PORTS'(bth_gmem_wlast);
      16: return NUM_PORTS'(bth_gmem_bready);
      17: return NUM_PORTS'(bth_gmem_arvalid);
      18: return NUM_PORTS'(bth_gmem_rready);
      default: return NUM_PORTS'(bth_apb_pready);
    endcase
  endfunction

  // The interrupt and the APB error are single bits outside the table above
  function automatic logic [1:0] extra_controls();
    return {bth_irq, bth_apb_pslverr};
  endfunction

  int unsigned cycle = 0;
  int          failures = 0;
  int          first_unknown  [NUM_CONTROLS + 2];
  bit          unknown_at_end [NUM_CONTROLS + 2];
  bit          reported_unknown [NUM_CONTROLS + 2];

  function automatic string control_name(int unsigned index);
    if (index < NUM_CONTROLS) return CONTROL_NAMES[index];
    return (index == NUM_CONTROLS) ? "bth_apb_pslverr" : "bth_irq";
  endfunction

  function automatic bit control_unknown(int unsigned index);
    logic [1:0] extra;
    if (index < NUM_CONTROLS) return $isunknown(control_value(index));
    extra = extra_controls();
    return $isunknown(extra[index-NUM_CONTROLS]);
  endfunction

  // Home agent
  // It answers each LRST with an LRST_ACK that grants HOME_CREDITS in every
  // class. Each RD is answered with DATA of the home image below, one at a
  // time.
  localparam int unsigned LRST_ANSWER_BOUND = 512;
  int unsigned  released_cycle;
  int           lrst_count    [NUM_LINKS];
  int           ack_cycle     [NUM_LINKS] = '{default: -1};
  int           read_count    [NUM_LINKS];
  int           data_cycle    [NUM_LINKS] = '{default: -1};
  link_msg_t    data_msg      [NUM_LINKS];

  function automatic line_data_t home_line(line_addr_t line_addr);
    line_data_t line;
    for (int word = 0; word < LINE_W / 32; word++) line[32*word+:32] = {line_addr[15:0], 8'hA5, 8'(word)};
    return line;
  endfunction

  always @(posedge clk) begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      link_bth_cmp_valid[link] <= 1'b0;
      if (rst_n && bth_link_rd_valid[link] === 1'b1 && bth_link_rd_msg[link].op === MSG_LRST) begin
        lrst_count[link]++;
        ack_cycle[link] = cycle + ACK_DELAY;
        $display("cycle %0d: link %0d sends LRST, grants %b", cycle, link, bth_link_rd_msg[link].data[15:0]);
        if (cycle < released_cycle + LRST_ANSWER_BOUND)
          check(1'b0, $sformatf("link %0d: LRST %0d cycles after reset, inside the answer bound", link,
                                cycle - released_cycle));
      end
      if (rst_n && bth_link_rd_valid[link] === 1'b1 && bth_link_rd_msg[link].op === MSG_RD) begin
        read_count[link]++;
        data_msg[link] = '0;
        data_msg[link].op = MSG_DATA;
        data_msg[link].tag = bth_link_rd_msg[link].tag;
        data_msg[link].line_addr = bth_link_rd_msg[link].line_addr;
        data_msg[link].mask = '1;
        data_msg[link].data = home_line(bth_link_rd_msg[link].line_addr);
        data_cycle[link] = cycle + ACK_DELAY;
        $display("cycle %0d: link %0d sends RD, tag %h, line %h", cycle, link, bth_link_rd_msg[link].tag,
                 bth_link_rd_msg[link].line_addr);
      end
      if (ack_cycle[link] == int'(cycle)) begin
        link_bth_cmp_valid[link] <= 1'b1;
        link_bth_cmp_msg[link] <= '0;
        link_bth_cmp_msg[link].op <= MSG_LRST_ACK;
        link_bth_cmp_msg[link].data[23:0] <= {8'(HOME_CREDITS), 8'(HOME_CREDITS), 8'(HOME_CREDITS)};
      end else if (data_cycle[link] == int'(cycle)) begin
        link_bth_cmp_valid[link] <= 1'b1;
        link_bth_cmp_msg[link] <= data_msg[link];
      end
    end
  end

  // GPU port 0
  // Whole-line bursts of two 256-bit beats at device scope, context 0. A
  // burst that does not finish within TRANSACTION_CYCLES fails the run.
  localparam int unsigned TRANSACTION_CYCLES = 2000;
  localparam logic [ADDR_W-1:0] TEST_ADDR = 48'h0000_1234_5000;

  task automatic wait_cycle(input string what, inout int unsigned waited);
    @(posedge clk);
    waited++;
    if (waited > TRANSACTION_CYCLES) $fatal(1, "%s: no progress in %0d cycles", what, TRANSACTION_CYCLES);
  endtask

  task automatic gpu_read(input logic [AXI_ID_W-1:0] id, input logic [ADDR_W-1:0] addr, output line_data_t line,
                          output logic [AXI_RESP_W-1:0] resp, output bit last_ok);
    int unsigned waited = 0;
    int unsigned beat = 0;
    @(negedge clk);
    gpu_bth_arid[0] = id;
    gpu_bth_araddr[0] = addr;
    gpu_bth_arlen[0] = 8'd1;
    gpu_bth_arsize[0] = 3'd5;
    gpu_bth_arburst[0] = AXI_BURST_INCR;
    gpu_bth_arvalid[0] = 1'b1;
    do wait_cycle("read address", waited); while (bth_gpu_arready[0] !== 1'b1);
    @(negedge clk) gpu_bth_arvalid[0] = 1'b0;
    resp = AXI_RESP_OKAY;
    last_ok = 1'b1;
    while (beat < 2) begin
      wait_cycle("read data", waited);
      if (bth_gpu_rvalid[0] === 1'b1) begin
        line[AXI_DATA_W*beat+:AXI_DATA_W] = bth_gpu_rdata[0];
        if (bth_gpu_rresp[0] !== AXI_RESP_OKAY) resp = bth_gpu_rresp[0];
        if (bth_gpu_rid[0] !== id || bth_gpu_rlast[0] !== (beat == 1)) last_ok = 1'b0;
        beat++;
      end
    end
  endtask

  task automatic gpu_write(input logic [AXI_ID_W-1:0] id, input logic [ADDR_W-1:0] addr, input line_data_t line,
                           output logic [AXI_RESP_W-1:0] resp, output bit id_ok);
    int unsigned waited = 0;
    @(negedge clk);
    gpu_bth_awid[0] = id;
    gpu_bth_awaddr[0] = addr;
    gpu_bth_awlen[0] = 8'd1;
    gpu_bth_awsize[0] = 3'd5;
    gpu_bth_awburst[0] = AXI_BURST_INCR;
    gpu_bth_awvalid[0] = 1'b1;
    do wait_cycle("write address", waited); while (bth_gpu_awready[0] !== 1'b1);
    @(negedge clk) gpu_bth_awvalid[0] = 1'b0;
    for (int beat = 0; beat < 2; beat++) begin
      gpu_bth_wdata[0] = line[AXI_DATA_W*beat+:AXI_DATA_W];
      gpu_bth_wstrb[0] = '1;
      gpu_bth_wlast[0] = beat == 1;
      gpu_bth_wvalid[0] = 1'b1;
      do wait_cycle("write data", waited); while (bth_gpu_wready[0] !== 1'b1);
      @(negedge clk) gpu_bth_wvalid[0] = 1'b0;
    end
    do wait_cycle("write response", waited); while (bth_gpu_bvalid[0] !== 1'b1);
    resp = bth_gpu_bresp[0];
    id_ok = bth_gpu_bid[0] === id;
  endtask

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      $display("FAIL %s", what);
      failures++;
    end
  endtask

  // Unknown control outputs
  always @(negedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < NUM_CONTROLS + 2; index++) begin
        if (control_unknown(index) && first_unknown[index] < 0) begin
          first_unknown[index] = cycle;
          $display("cycle %0d: %s is unknown", cycle, control_name(index));
        end
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    for (int index = 0; index < NUM_CONTROLS + 2; index++) first_unknown[index] = -1;

    repeat (RESET_CYCLES) @(posedge clk);
    for (int index = 0; index < NUM_CONTROLS + 2; index++) begin
      if (control_unknown(index)) begin
        $display("in reset: %s is unknown", control_name(index));
        failures++;
      end
    end
    @(negedge clk) rst_n = 1'b1;
    released_cycle = cycle;
    $display("cycle %0d: reset released", cycle);

    repeat (RUN_CYCLES) @(posedge clk);
    @(negedge clk);
    for (int index = 0; index < NUM_CONTROLS + 2; index++) begin
      unknown_at_end[index] = control_unknown(index);
      if (first_unknown[index] >= 0) begin
        reported_unknown[index] = 1'b1;
        $display("FAIL %s: unknown from cycle %0d%s", control_name(index), first_unknown[index],
                 unknown_at_end[index] ? " to the end" : ", known at the end");
        failures++;
      end
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      check(lrst_count[link] == 1, $sformatf("link %0d: %0d LRST messages seen, one expected", link, lrst_count[link]));
    end

    // A load that misses and is filled from the home, a store over it, and
    // a load that must return the stored line
    begin
      line_data_t              read_line;
      line_data_t              store_line;
      logic [AXI_RESP_W-1:0]   resp;
      bit                      framing_ok;
      line_addr_t              test_line;

      test_line = TEST_ADDR[ADDR_W-1:LINE_OFFSET_W];
      gpu_read(8'h11, TEST_ADDR, read_line, resp, framing_ok);
      $display("cycle %0d: load 1 answered, resp %b", cycle, resp);
      check(read_count[0] == 1, $sformatf("load 1: %0d RD messages on link 0, one expected", read_count[0]));
      check(resp === AXI_RESP_OKAY && framing_ok, "load 1: response code, ID or RLAST");
      check(read_line === home_line(test_line), "load 1: data differs from the home line");

      for (int word = 0; word < LINE_W / 32; word++) store_line[32*word+:32] = 32'hC0DE_0000 + 32'(word);
      gpu_write(8'h22, TEST_ADDR, store_line, resp, framing_ok);
      $display("cycle %0d: store answered, resp %b", cycle, resp);
      check(resp === AXI_RESP_OKAY && framing_ok, "store: response code or ID");

      gpu_read(8'h33, TEST_ADDR, read_line, resp, framing_ok);
      $display("cycle %0d: load 2 answered, resp %b", cycle, resp);
      check(read_count[0] == 1, $sformatf("load 2: %0d RD messages on link 0 in all, the line should hit", read_count[0]));
      check(resp === AXI_RESP_OKAY && framing_ok, "load 2: response code, ID or RLAST");
      check(read_line === store_line, "load 2: data differs from the stored line");
    end

    // The transaction phase is watched for unknown controls as well
    for (int index = 0; index < NUM_CONTROLS + 2; index++) begin
      if (first_unknown[index] >= 0 && !reported_unknown[index]) begin
        $display("FAIL %s: unknown from cycle %0d", control_name(index), first_unknown[index]);
        failures++;
      end
    end

    if (failures != 0) $fatal(1, "%0d failures after %0d cycles", failures, cycle);
    $display("PASS: every control output known from reset through cycle %0d, load, store and load checked", cycle);
    $finish;
  end
endmodule
