// Inbound host-access unit. Host reads and writes from every link leave on
// one 512-bit AXI4 master as single-beat line transfers, 64 at most in
// flight. Writes share AWID 0 and sit in a ring of line hashes until their B,
// and a read whose hash matches a live ring entry parks in a wait slot until
// every write it matched has its B, so that reads to other lines pass it.
// Answers go back to the requesting link as HRD_DATA, HWR_ACK or HERR.
module bth_inbound
  import bth_pkg::*;
#(
    parameter int NUM_LINKS = BUILD_LINKS
) (
    input logic clk,
    input logic rst_n,

    // Ready to take host requests, one cycle after reset
    output logic inb_ready,

    // Links
    input  logic      link_inb_hreq_valid[NUM_LINKS],
    input  link_msg_t link_inb_hreq      [NUM_LINKS],
    output logic      inb_link_hreq_ready[NUM_LINKS],
    output logic      inb_link_hcmp_valid[NUM_LINKS],
    output link_msg_t inb_link_hcmp      [NUM_LINKS],
    input  logic      link_inb_hcmp_ready[NUM_LINKS],

    // Host-access master, AW and W
    output logic [   MEM_ID_W-1:0] bth_gmem_awid,
    output logic [     ADDR_W-1:0] bth_gmem_awaddr,
    output logic [  AXI_LEN_W-1:0] bth_gmem_awlen,
    output logic [ AXI_SIZE_W-1:0] bth_gmem_awsize,
    output logic [AXI_BURST_W-1:0] bth_gmem_awburst,
    output logic                   bth_gmem_awlock,
    output logic [            3:0] bth_gmem_awcache,
    output logic [            2:0] bth_gmem_awprot,
    output logic [            3:0] bth_gmem_awqos,
    output logic                   bth_gmem_awvalid,
    input  logic                   gmem_bth_awready,
    output logic [ MEM_DATA_W-1:0] bth_gmem_wdata,
    output logic [ MEM_STRB_W-1:0] bth_gmem_wstrb,
    output logic                   bth_gmem_wlast,
    output logic                   bth_gmem_wvalid,
    input  logic                   gmem_bth_wready,

    // Host-access master, B
    input  logic [  MEM_ID_W-1:0] gmem_bth_bid,
    input  logic [AXI_RESP_W-1:0] gmem_bth_bresp,
    input  logic                  gmem_bth_bvalid,
    output logic                  bth_gmem_bready,

    // Host-access master, AR and R
    output logic [   MEM_ID_W-1:0] bth_gmem_arid,
    output logic [     ADDR_W-1:0] bth_gmem_araddr,
    output logic [  AXI_LEN_W-1:0] bth_gmem_arlen,
    output logic [ AXI_SIZE_W-1:0] bth_gmem_arsize,
    output logic [AXI_BURST_W-1:0] bth_gmem_arburst,
    output logic                   bth_gmem_arlock,
    output logic [            3:0] bth_gmem_arcache,
    output logic [            2:0] bth_gmem_arprot,
    output logic [            3:0] bth_gmem_arqos,
    output logic                   bth_gmem_arvalid,
    input  logic                   gmem_bth_arready,
    input  logic [   MEM_ID_W-1:0] gmem_bth_rid,
    input  logic [ MEM_DATA_W-1:0] gmem_bth_rdata,
    input  logic [ AXI_RESP_W-1:0] gmem_bth_rresp,
    input  logic                   gmem_bth_rlast,
    input  logic                   gmem_bth_rvalid,
    output logic                   bth_gmem_rready,

    // Control
    output logic      inb_ctrl_err_valid,
    output link_err_t inb_ctrl_err
);

  localparam int OUTSTANDING = 64;
  localparam int COUNT_W = $clog2(OUTSTANDING + 1);
  localparam int RING_W = $clog2(OUTSTANDING);
  localparam int READ_IDS = 1 << MEM_ID_W;
  localparam int WAIT_SLOTS = 2;
  localparam logic [AXI_SIZE_W-1:0] LINE_SIZE = AXI_SIZE_W'(LINE_OFFSET_W);
  localparam logic [3:0] HOST_CACHE = 4'b0010;

  // Requester of a host access, kept while it is on the master
  typedef struct packed {
    logic [LINK_ID_W-1:0]  link;
    logic [LINK_TAG_W-1:0] tag;
  } host_ref_t;

  localparam int HOST_REF_W = $bits(host_ref_t);

  typedef struct packed {
    host_ref_t  requester;
    line_addr_t line_addr;
  } host_read_t;

  typedef struct packed {
    line_addr_t line_addr;
    byte_mask_t mask;
    line_data_t data;
  } host_write_t;

  logic                          active_q;

  // Link heads
  logic        [  NUM_LINKS-1:0] head_read;
  logic        [  NUM_LINKS-1:0] head_write;
  logic        [  NUM_LINKS-1:0] head_other;
  logic        [  NUM_LINKS-1:0] read_grant;
  logic        [  NUM_LINKS-1:0] write_grant;
  logic                          read_offer;
  logic                          read_take;
  logic                          write_offer;
  logic                          write_take;
  // A read leaves its data and mask behind, and both drop the opcode
  /* verilator lint_off UNUSEDSIGNAL */
  link_msg_t                     read_head;
  link_msg_t                     write_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  LINK_ID_W-1:0] read_head_link;
  logic        [  LINK_ID_W-1:0] write_head_link;

  // Outstanding count
  logic        [    COUNT_W-1:0] outstanding_q;

  // Write ring
  logic        [OUTSTANDING-1:0] ring_live_q;
  line_hash_t                    ring_hash_q          [OUTSTANDING];
  logic        [     RING_W-1:0] ring_tail_q;
  logic        [     RING_W-1:0] ring_head_q;
  logic        [     RING_W-1:0] ring_head_next;
  host_ref_t                     write_ref;
  logic        [OUTSTANDING-1:0] ring_retire;
  host_ref_t                     ring_head_ref;
  logic        [    COUNT_W-1:0] aw_pending_q;

  // Write skid and write stage, AW and W
  host_write_t                   write_taken;
  logic                          write_skid_ready;
  logic                          write_skid_valid;
  host_write_t                   write_skid_data;
  logic                          write_stage_valid_q;
  logic                          aw_sent_q;
  logic                          w_sent_q;
  host_write_t                   write_stage_q;
  logic                          aw_fire;
  logic                          aw_done;
  logic                          w_done;
  logic                          write_stage_free;
  logic                          write_stage_load;

  // Read skid, intake and wait slots
  host_read_t                    read_taken;
  logic                          read_skid_ready;
  logic                          read_skid_valid;
  host_read_t                    read_skid_data;
  logic                          intake_valid_q;
  host_read_t                    intake_q;
  logic                          intake_open;
  logic                          intake_load;
  logic        [OUTSTANDING-1:0] intake_match;
  logic                          intake_blocked;
  logic                          intake_leaving;
  logic                          intake_parks;
  logic        [ WAIT_SLOTS-1:0] wait_valid_q;
  host_read_t                    wait_q               [ WAIT_SLOTS];
  logic        [OUTSTANDING-1:0] wait_blocker_q       [ WAIT_SLOTS];
  logic        [ WAIT_SLOTS-1:0] wait_ready;
  logic        [ WAIT_SLOTS-1:0] wait_pick;
  logic        [ WAIT_SLOTS-1:0] wait_free_pick;
  logic        [ WAIT_SLOTS-1:0] wait_issue;

  // AR stage and read IDs
  logic                          ar_valid_q;
  logic        [   MEM_ID_W-1:0] ar_id_q;
  line_addr_t                    ar_line_q;
  logic                          ar_free;
  logic                          ar_issue;
  host_read_t                    ar_chosen;
  logic        [   READ_IDS-1:1] read_id_free_q;
  logic        [   MEM_ID_W-1:0] read_id;
  logic                          read_id_found;
  logic        [   READ_IDS-1:0] read_id_live;

  // Answers
  logic                          r_accept;
  logic                          r_stray;
  logic                          b_accept;
  logic                          b_stray;
  logic                          read_answer_valid_q;
  logic        [   MEM_ID_W-1:0] read_answer_id_q;
  logic        [ AXI_RESP_W-1:0] read_answer_resp_q;
  line_data_t                    read_answer_data_q;
  host_ref_t                     read_answer_ref;
  logic                          read_answer_leave;
  logic                          write_answer_valid_q;
  host_ref_t                     write_answer_ref_q;
  logic        [ AXI_RESP_W-1:0] write_answer_resp_q;
  logic                          write_answer_leave;
  logic        [  NUM_LINKS-1:0] answer_pick_write;
  logic        [  NUM_LINKS-1:0] prefer_write_q;
  logic                          err_extra_q;

  // ---------------------------------------------------------------------------
  // Start-up
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign inb_ready = active_q;

  // ---------------------------------------------------------------------------
  // Link heads
  // ---------------------------------------------------------------------------
  // A link head is a read, a write or anything else, which is dropped
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_head
    assign head_read[link] = active_q && link_inb_hreq_valid[link]
        && link_inb_hreq[link].op == MSG_HRD;
    assign head_write[link] = active_q && link_inb_hreq_valid[link]
        && link_inb_hreq[link].op == MSG_HWR;
    assign head_other[link] = active_q && link_inb_hreq_valid[link] && !head_read[link]
        && !head_write[link];

    assign inb_link_hreq_ready[link] = (read_take && read_grant[link])
        || (write_take && write_grant[link]) || head_other[link];
  end

  bth_rr_arb #(
      .N(NUM_LINKS)
  ) u_read_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(head_read),
      .advance(read_take),
      .grant  (read_grant)
  );

  bth_rr_arb #(
      .N(NUM_LINKS)
  ) u_write_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(head_write),
      .advance(write_take),
      .grant  (write_grant)
  );

  always_comb begin
    read_head       = '0;
    write_head      = '0;
    read_head_link  = '0;
    write_head_link = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (read_grant[link]) begin
        read_head      = link_inb_hreq[link];
        read_head_link = LINK_ID_W'(link);
      end
      if (write_grant[link]) begin
        write_head      = link_inb_hreq[link];
        write_head_link = LINK_ID_W'(link);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  // A write enters the ring when it is taken from its link, and goes on to
  // the AW/W stage in that cycle if the stage is free or finishing, or to the
  // skid register otherwise. We take a write only while the skid is empty, so
  // AWREADY and WREADY never reach the link's hreq ready.
  assign write_taken = '{
          line_addr: write_head.line_addr,
          mask: write_head.mask,
          data: write_head.data
      };
  assign write_offer = head_write != '0 && outstanding_q < COUNT_W'(OUTSTANDING);
  assign write_take = write_offer && write_skid_ready;

  assign aw_fire = bth_gmem_awvalid && gmem_bth_awready;
  assign aw_done = aw_sent_q || gmem_bth_awready;
  assign w_done = w_sent_q || gmem_bth_wready;
  assign write_stage_free = !write_stage_valid_q || (aw_done && w_done);
  assign write_stage_load = write_stage_free && write_skid_valid;

  bth_skid #(
      .WIDTH($bits(host_write_t))
  ) u_write_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write_offer),
      .push_ready(write_skid_ready),
      .push_data (write_taken),
      .pop_valid (write_skid_valid),
      .pop_ready (write_stage_free),
      .pop_data  (write_skid_data)
  );

  // The stage reloads in the cycle both of its halves are taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_stage_valid_q <= 1'b0;
      aw_sent_q           <= 1'b0;
      w_sent_q            <= 1'b0;
    end else if (write_stage_free) begin
      write_stage_valid_q <= write_stage_load;
      aw_sent_q           <= 1'b0;
      w_sent_q            <= 1'b0;
    end else begin
      aw_sent_q <= aw_done;
      w_sent_q  <= w_done;
    end
  end

  always_ff @(posedge clk) begin
    if (write_stage_load) begin
      write_stage_q <= write_skid_data;
    end
  end

  assign bth_gmem_awid = '0;
  assign bth_gmem_awaddr = {write_stage_q.line_addr, LINE_OFFSET_W'(0)};
  assign bth_gmem_awlen = '0;
  assign bth_gmem_awsize = LINE_SIZE;
  assign bth_gmem_awburst = AXI_BURST_INCR;
  assign bth_gmem_awlock = 1'b0;
  assign bth_gmem_awcache = HOST_CACHE;
  assign bth_gmem_awprot = '0;
  assign bth_gmem_awqos = '0;
  assign bth_gmem_awvalid = write_stage_valid_q && !aw_sent_q;
  assign bth_gmem_wdata = write_stage_q.data;
  assign bth_gmem_wstrb = write_stage_q.mask;
  assign bth_gmem_wlast = 1'b1;
  assign bth_gmem_wvalid = write_stage_valid_q && !w_sent_q;

  // ---------------------------------------------------------------------------
  // Write ring
  // ---------------------------------------------------------------------------
  // Writes complete in order, so the ring head is always the write that the
  // next B answers. Its requester is read one cycle ahead from the table.
  assign b_accept = gmem_bth_bvalid && bth_gmem_bready;
  assign b_stray = gmem_bth_bid != '0 || aw_pending_q == '0;

  always_comb begin
    ring_retire = '0;
    if (b_accept && !b_stray) begin
      ring_retire[ring_head_q] = 1'b1;
    end
  end

  assign ring_head_next = ring_head_q + RING_W'(b_accept && !b_stray);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_tail_q  <= '0;
      ring_head_q  <= '0;
      aw_pending_q <= '0;
    end else begin
      ring_tail_q  <= ring_tail_q + RING_W'(write_take);
      ring_head_q  <= ring_head_next;
      aw_pending_q <= aw_pending_q + COUNT_W'(aw_fire) - COUNT_W'(b_accept && !b_stray);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_live_q <= '0;
    end else begin
      for (int slot = 0; slot < OUTSTANDING; slot++) begin
        if (write_take && ring_tail_q == RING_W'(slot)) begin
          ring_live_q[slot] <= 1'b1;
        end else if (ring_retire[slot]) begin
          ring_live_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Hashes are qualified by the live bits, so they need no reset
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < OUTSTANDING; slot++) begin
      if (write_take && ring_tail_q == RING_W'(slot)) begin
        ring_hash_q[slot] <= line_hash(write_head.line_addr);
      end
    end
  end

  assign write_ref = '{link: write_head_link, tag: write_head.tag};

  // A B comes at least two cycles after its write entered the ring, so the
  // head row read here is never the one being written
  bth_ram_1r1w #(
      .DEPTH        (OUTSTANDING),
      .WIDTH        (HOST_REF_W),
      .FLOP_MAX_BITS(0)
  ) u_write_table (
      .clk          (clk),
      .read_enable  (1'b1),
      .read_address (ring_head_next),
      .read_data    (ring_head_ref),
      .write_enable (write_take),
      .write_address(ring_tail_q),
      .write_data   (write_ref),
      .write_mask   ({HOST_REF_W{1'b1}})
  );

  // ---------------------------------------------------------------------------
  // Read intake
  // ---------------------------------------------------------------------------
  // A read in the intake register is compared with every live ring hash.
  // Unblocked, it goes to the AR stage; blocked, it parks in a wait slot with
  // the ring entries it matched. As on the write side, a read is taken from
  // its link only while the skid register in front of the intake is empty.
  // A read that waits in the skid is compared later, against writes that may
  // have arrived after it, which only holds it longer.
  for (genvar slot = 0; slot < OUTSTANDING; slot++) begin : g_compare
    assign intake_match[slot] = ring_live_q[slot] && ring_hash_q[slot] == line_hash(
        intake_q.line_addr
    ) && !ring_retire[slot];
  end

  assign intake_blocked = intake_match != '0;
  assign read_taken = '{
          requester: '{link: read_head_link, tag: read_head.tag},
          line_addr: read_head.line_addr
      };
  assign read_offer = head_read != '0;
  assign read_take = read_offer && read_skid_ready;
  assign intake_open = !intake_valid_q || intake_leaving;
  assign intake_load = intake_open && read_skid_valid;

  bth_skid #(
      .WIDTH($bits(host_read_t))
  ) u_read_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_offer),
      .push_ready(read_skid_ready),
      .push_data (read_taken),
      .pop_valid (read_skid_valid),
      .pop_ready (intake_open),
      .pop_data  (read_skid_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid_q <= 1'b0;
    end else if (intake_open) begin
      intake_valid_q <= intake_load;
    end
  end

  always_ff @(posedge clk) begin
    if (intake_load) begin
      intake_q <= read_skid_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Wait slots
  // ---------------------------------------------------------------------------
  always_comb begin
    wait_pick      = '0;
    wait_free_pick = '0;
    for (int slot = WAIT_SLOTS - 1; slot >= 0; slot--) begin
      if (wait_ready[slot]) begin
        wait_pick = '0;
        wait_pick[slot] = 1'b1;
      end
      if (!wait_valid_q[slot]) begin
        wait_free_pick = '0;
        wait_free_pick[slot] = 1'b1;
      end
    end
  end

  assign intake_parks = intake_valid_q && intake_blocked && wait_free_pick != '0;

  for (genvar slot = 0; slot < WAIT_SLOTS; slot++) begin : g_wait
    assign wait_ready[slot] = wait_valid_q[slot] && wait_blocker_q[slot] == '0;
    assign wait_issue[slot] = ar_issue && wait_pick[slot];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_valid_q[slot]   <= 1'b0;
        wait_blocker_q[slot] <= '0;
      end else if (intake_parks && wait_free_pick[slot]) begin
        wait_valid_q[slot]   <= 1'b1;
        wait_blocker_q[slot] <= intake_match;
      end else begin
        if (wait_issue[slot]) begin
          wait_valid_q[slot] <= 1'b0;
        end
        wait_blocker_q[slot] <= wait_blocker_q[slot] & ~ring_retire;
      end
    end

    always_ff @(posedge clk) begin
      if (intake_parks && wait_free_pick[slot]) begin
        wait_q[slot] <= intake_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AR stage and read IDs
  // ---------------------------------------------------------------------------
  // Parked reads go first. A read needs a free ID and room under the limit
  // after this cycle's write.
  bth_ffs #(
      .N(READ_IDS)
  ) u_read_id_ffs (
      .vector({read_id_free_q, 1'b0}),
      .index (read_id),
      .found (read_id_found)
  );

  assign ar_free = !ar_valid_q || gmem_bth_arready;
  assign ar_issue = ar_free && read_id_found
      && (outstanding_q + COUNT_W'(write_take)) < COUNT_W'(OUTSTANDING)
      && (wait_ready != '0 || (intake_valid_q && !intake_blocked));
  assign intake_leaving = (ar_issue && wait_ready == '0) || intake_parks;

  always_comb begin
    ar_chosen = intake_q;
    for (int slot = 0; slot < WAIT_SLOTS; slot++) begin
      if (wait_pick[slot]) begin
        ar_chosen = wait_q[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= ar_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_issue) begin
      ar_id_q   <= read_id;
      ar_line_q <= ar_chosen.line_addr;
    end
  end

  assign bth_gmem_arid = ar_id_q;
  assign bth_gmem_araddr = {ar_line_q, LINE_OFFSET_W'(0)};
  assign bth_gmem_arlen = '0;
  assign bth_gmem_arsize = LINE_SIZE;
  assign bth_gmem_arburst = AXI_BURST_INCR;
  assign bth_gmem_arlock = 1'b0;
  assign bth_gmem_arcache = HOST_CACHE;
  assign bth_gmem_arprot = '0;
  assign bth_gmem_arqos = '0;
  assign bth_gmem_arvalid = ar_valid_q;

  // An ID is free again once its answer has left for the link
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_id_free_q <= '1;
    end else begin
      for (int id = 1; id < READ_IDS; id++) begin
        if (ar_issue && read_id == MEM_ID_W'(id)) begin
          read_id_free_q[id] <= 1'b0;
        end else if (read_answer_leave && read_answer_id_q == MEM_ID_W'(id)) begin
          read_id_free_q[id] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outstanding count
  // ---------------------------------------------------------------------------
  // A read counts from its ID to its answer, a write from the ring to its B
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + COUNT_W'(write_take) + COUNT_W'(ar_issue)
          - COUNT_W'(read_answer_leave) - COUNT_W'(b_accept && !b_stray);
    end
  end

  // ---------------------------------------------------------------------------
  // Read answers
  // ---------------------------------------------------------------------------
  // The answer stage rereads its requester every cycle, because the table
  // output holds for one cycle only.
  assign bth_gmem_rready = active_q && (!read_answer_valid_q || read_answer_leave);
  assign r_accept = gmem_bth_rvalid && bth_gmem_rready;
  assign read_id_live = {~read_id_free_q, 1'b0};
  assign r_stray = !read_id_live[gmem_bth_rid]
      || (read_answer_valid_q && read_answer_id_q == gmem_bth_rid)
      || (ar_valid_q && ar_id_q == gmem_bth_rid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_answer_valid_q <= 1'b0;
    end else if (!read_answer_valid_q || read_answer_leave) begin
      read_answer_valid_q <= r_accept && !r_stray;
    end
  end

  always_ff @(posedge clk) begin
    if (r_accept && !r_stray) begin
      read_answer_id_q   <= gmem_bth_rid;
      read_answer_resp_q <= gmem_bth_rresp;
      read_answer_data_q <= gmem_bth_rdata;
    end
  end

  bth_ram_1r1w #(
      .DEPTH        (READ_IDS),
      .WIDTH        (HOST_REF_W),
      .FLOP_MAX_BITS(0)
  ) u_read_table (
      .clk          (clk),
      .read_enable  (1'b1),
      .read_address (bth_gmem_rready ? gmem_bth_rid : read_answer_id_q),
      .read_data    (read_answer_ref),
      .write_enable (ar_issue),
      .write_address(read_id),
      .write_data   (ar_chosen.requester),
      .write_mask   ({HOST_REF_W{1'b1}})
  );

  // ---------------------------------------------------------------------------
  // Write answers
  // ---------------------------------------------------------------------------
  assign bth_gmem_bready = active_q && (!write_answer_valid_q || write_answer_leave);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_answer_valid_q <= 1'b0;
    end else if (!write_answer_valid_q || write_answer_leave) begin
      write_answer_valid_q <= b_accept && !b_stray;
    end
  end

  always_ff @(posedge clk) begin
    if (b_accept && !b_stray) begin
      write_answer_ref_q  <= ring_head_ref;
      write_answer_resp_q <= gmem_bth_bresp;
    end
  end

  // ---------------------------------------------------------------------------
  // Host completions
  // ---------------------------------------------------------------------------
  // A link offered a read and a write answer in one cycle alternates them.
  // An AXI error becomes HERR with the response code in data[1:0].
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_answer
    logic      read_here;
    logic      write_here;
    link_msg_t message;

    assign read_here = read_answer_valid_q && read_answer_ref.link == LINK_ID_W'(link);
    assign write_here = write_answer_valid_q && write_answer_ref_q.link == LINK_ID_W'(link);
    assign answer_pick_write[link] = write_here && (!read_here || prefer_write_q[link]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prefer_write_q[link] <= 1'b0;
      end else if (read_here && write_here && link_inb_hcmp_ready[link]) begin
        prefer_write_q[link] <= !answer_pick_write[link];
      end
    end

    always_comb begin
      message = '0;
      if (answer_pick_write[link]) begin
        message.tag = write_answer_ref_q.tag;
        if (write_answer_resp_q[1]) begin
          message.op        = MSG_HERR;
          message.data[1:0] = write_answer_resp_q;
        end else begin
          message.op = MSG_HWR_ACK;
        end
      end else begin
        message.tag = read_answer_ref.tag;
        if (read_answer_resp_q[1]) begin
          message.op        = MSG_HERR;
          message.data[1:0] = read_answer_resp_q;
        end else begin
          message.op   = MSG_HRD_DATA;
          message.mask = '1;
          message.data = read_answer_data_q;
        end
      end
    end

    assign inb_link_hcmp_valid[link] = read_here || write_here;
    assign inb_link_hcmp[link] = message;
  end

  always_comb begin
    read_answer_leave  = 1'b0;
    write_answer_leave = 1'b0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (link_inb_hcmp_ready[link] && inb_link_hcmp_valid[link]) begin
        if (answer_pick_write[link]) begin
          write_answer_leave = 1'b1;
        end else begin
          read_answer_leave = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stray answers
  // ---------------------------------------------------------------------------
  // A stray B and a stray R in one cycle give two reports, the second one a
  // cycle later; more strays while one waits are merged with it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inb_ctrl_err_valid <= 1'b0;
      err_extra_q        <= 1'b0;
    end else begin
      inb_ctrl_err_valid <= (b_accept && b_stray) || (r_accept && r_stray) || err_extra_q;
      err_extra_q <= (b_accept && b_stray && r_accept && r_stray)
          || (err_extra_q && ((b_accept && b_stray) || (r_accept && r_stray)));
    end
  end

  assign inb_ctrl_err = '{
          type_code: LINK_ERR_HOST_STRAY,
          status: CMPL_LINK_ERR,
          ctx: '0,
          line_addr: '0
      };

  // Every access is one beat
  logic unused_rlast;
  assign unused_rlast = gmem_bth_rlast;

endmodule
