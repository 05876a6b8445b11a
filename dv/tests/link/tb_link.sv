// Link unit test top: slice-to-link crossbar, one link per socket and the
// fill crossbar, with every struct port split into plain fields for the C++
// harness
module tb_link
  import bth_pkg::*;
  import bth_link_pkg::*;
#(
    parameter int NUM_SLICES  = BUILD_SLICES,
    parameter int NUM_LINKS   = BUILD_LINKS,
    parameter int QUEUE_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Configuration
    input logic [TIMEOUT_W-1:0] cfg_timeout,
    input logic                 cfg_map_split,
    input logic [          4:0] cfg_ilv_bit,
    input logic [   PAGE_W-1:0] cfg_split_page,

    // Slice requests
    input  logic [NUM_SLICES-1:0]                    req_valid,
    output logic [NUM_SLICES-1:0]                    req_ready,
    input  logic [NUM_SLICES-1:0][              1:0] req_kind,
    input  logic [NUM_SLICES-1:0][  LINE_ADDR_W-1:0] req_line,
    input  logic [NUM_SLICES-1:0][       MASK_W-1:0] req_mask,
    input  logic [NUM_SLICES-1:0][       LINE_W-1:0] req_data,
    input  logic [NUM_SLICES-1:0]                    req_poison,
    input  logic [NUM_SLICES-1:0][        CTX_W-1:0] req_ctx,
    input  logic [NUM_SLICES-1:0][              5:0] req_acct,
    input  logic [NUM_SLICES-1:0][       MSHR_W-1:0] req_mshr,
    input  logic [NUM_SLICES-1:0][              3:0] req_atom_op,
    input  logic [NUM_SLICES-1:0]                    req_atom_wide,
    input  logic [NUM_SLICES-1:0][LINE_OFFSET_W-1:0] req_atom_offset,

    // Fills at the slices
    output logic [NUM_SLICES-1:0]                 fill_valid,
    input  logic [NUM_SLICES-1:0]                 fill_ready,
    output logic [NUM_SLICES-1:0][SLICE_ID_W-1:0] fill_slice,
    output logic [NUM_SLICES-1:0][    MSHR_W-1:0] fill_mshr,
    output logic [NUM_SLICES-1:0][           1:0] fill_status,
    output logic [NUM_SLICES-1:0][    LINE_W-1:0] fill_data,

    // Write answers
    output logic [NUM_LINKS-1:0]      ack_valid,
    output logic [NUM_LINKS-1:0][5:0] ack_acct,
    output logic [NUM_LINKS-1:0][1:0] ack_status,

    // Queue heads, watched for the entry time of each request
    output logic [NUM_LINKS-1:0][NUM_SLICES-1:0] head_valid,
    output logic [NUM_LINKS-1:0][NUM_SLICES-1:0] head_ready,

    // Wire, rd channel
    output logic [NUM_LINKS-1:0]                  rd_valid,
    output logic [NUM_LINKS-1:0][            3:0] rd_op,
    output logic [NUM_LINKS-1:0][ LINK_TAG_W-1:0] rd_tag,
    output logic [NUM_LINKS-1:0][LINE_ADDR_W-1:0] rd_line,
    output logic [NUM_LINKS-1:0][      CTX_W-1:0] rd_ctx,
    output logic [NUM_LINKS-1:0][           31:0] rd_data_low,

    // Wire, wr channel
    output logic [NUM_LINKS-1:0]                    wr_valid,
    output logic [NUM_LINKS-1:0][              3:0] wr_op,
    output logic [NUM_LINKS-1:0][   LINK_TAG_W-1:0] wr_tag,
    output logic [NUM_LINKS-1:0][  LINE_ADDR_W-1:0] wr_line,
    output logic [NUM_LINKS-1:0][       MASK_W-1:0] wr_mask,
    output logic [NUM_LINKS-1:0][       LINE_W-1:0] wr_data,
    output logic [NUM_LINKS-1:0]                    wr_poison,
    output logic [NUM_LINKS-1:0][        CTX_W-1:0] wr_ctx,
    output logic [NUM_LINKS-1:0][              3:0] wr_atom_op,
    output logic [NUM_LINKS-1:0]                    wr_atom_wide,
    output logic [NUM_LINKS-1:0][LINE_OFFSET_W-1:0] wr_atom_offset,

    // Wire, host channels
    input  logic [NUM_LINKS-1:0]                  hreq_valid,
    input  logic [NUM_LINKS-1:0][            3:0] hreq_op,
    input  logic [NUM_LINKS-1:0][ LINK_TAG_W-1:0] hreq_tag,
    input  logic [NUM_LINKS-1:0][LINE_ADDR_W-1:0] hreq_line,
    input  logic [NUM_LINKS-1:0][     MASK_W-1:0] hreq_mask,
    input  logic [NUM_LINKS-1:0][     LINE_W-1:0] hreq_data,
    output logic [NUM_LINKS-1:0]                  hcmp_valid,
    output logic [NUM_LINKS-1:0][            3:0] hcmp_op,
    output logic [NUM_LINKS-1:0][ LINK_TAG_W-1:0] hcmp_tag,
    output logic [NUM_LINKS-1:0][     MASK_W-1:0] hcmp_mask,
    output logic [NUM_LINKS-1:0][     LINE_W-1:0] hcmp_data,
    input  logic [NUM_LINKS-1:0]                  hcmp_credit,

    // Inbound unit side of the host channels
    output logic [NUM_LINKS-1:0]                  inb_hreq_valid,
    input  logic [NUM_LINKS-1:0]                  inb_hreq_ready,
    output logic [NUM_LINKS-1:0][            3:0] inb_hreq_op,
    output logic [NUM_LINKS-1:0][ LINK_TAG_W-1:0] inb_hreq_tag,
    output logic [NUM_LINKS-1:0][LINE_ADDR_W-1:0] inb_hreq_line,
    output logic [NUM_LINKS-1:0][     MASK_W-1:0] inb_hreq_mask,
    output logic [NUM_LINKS-1:0][     LINE_W-1:0] inb_hreq_data,
    input  logic [NUM_LINKS-1:0]                  inb_hcmp_valid,
    output logic [NUM_LINKS-1:0]                  inb_hcmp_ready,
    input  logic [NUM_LINKS-1:0][            3:0] inb_hcmp_op,
    input  logic [NUM_LINKS-1:0][ LINK_TAG_W-1:0] inb_hcmp_tag,
    input  logic [NUM_LINKS-1:0][     MASK_W-1:0] inb_hcmp_mask,
    input  logic [NUM_LINKS-1:0][     LINE_W-1:0] inb_hcmp_data,

    // Wire, credits and completions
    input  logic [NUM_LINKS-1:0]                 rd_credit,
    input  logic [NUM_LINKS-1:0]                 wr_credit,
    input  logic [NUM_LINKS-1:0]                 cmp_valid,
    input  logic [NUM_LINKS-1:0][           3:0] cmp_op,
    input  logic [NUM_LINKS-1:0][LINK_TAG_W-1:0] cmp_tag,
    input  logic [NUM_LINKS-1:0][    LINE_W-1:0] cmp_data,
    output logic [NUM_LINKS-1:0]                 cmp_credit,
    output logic [NUM_LINKS-1:0]                 hreq_credit,

    // Control
    output logic [NUM_LINKS-1:0]                   link_up,
    output logic [NUM_LINKS-1:0]                   err_valid,
    output logic [NUM_LINKS-1:0][             3:0] err_type,
    output logic [NUM_LINKS-1:0][             1:0] err_status,
    output logic [NUM_LINKS-1:0][       CTX_W-1:0] err_ctx,
    output logic [NUM_LINKS-1:0][ LINE_ADDR_W-1:0] err_line,
    output logic [NUM_LINKS-1:0][DROP_COUNT_W-1:0] drop_count
);

  cfg_t            cfg;

  logic            slice_xbar_lreq_valid[NUM_SLICES];
  slice_link_req_t slice_xbar_lreq      [NUM_SLICES];
  lreq_room_t      xbar_slice_lreq_room [NUM_SLICES];
  logic            xbar_link_lreq_valid [ NUM_LINKS] [NUM_SLICES];
  slice_link_req_t xbar_link_lreq       [ NUM_LINKS] [NUM_SLICES];
  logic            link_xbar_lreq_ready [ NUM_LINKS] [NUM_SLICES];
  stamp_t          xbar_link_lreq_stamp [ NUM_LINKS] [NUM_SLICES];
  stamp_t          link_xbar_lreq_stamp [ NUM_LINKS];
  logic            link_xbar_fill_valid [ NUM_LINKS];
  link_slice_rsp_t link_xbar_fill       [ NUM_LINKS];
  logic            xbar_link_fill_ready [ NUM_LINKS];
  logic            xbar_slice_fill_valid[NUM_SLICES];
  link_slice_rsp_t xbar_slice_fill      [NUM_SLICES];
  logic            slice_xbar_fill_ready[NUM_SLICES];

  assign cfg = '{
          scrub_share: 2'd0,
          host_base: '0,
          host_limit: '1,
          map_split: cfg_map_split,
          ilv_bit: cfg_ilv_bit,
          split_page: cfg_split_page,
          timeout: cfg_timeout
      };

  // Slices. Each sends, as a slice does, only with the room bits of its
  // request's home link, and the harness sees that as a ready.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    assign slice_xbar_lreq_valid[slice] = req_valid[slice] && req_ready[slice];
    assign slice_xbar_lreq[slice] = '{
            kind: lreq_kind_e'(req_kind[slice]),
            line_addr: req_line[slice],
            mask: req_mask[slice],
            data: req_data[slice],
            poison: req_poison[slice],
            ctx: req_ctx[slice],
            acct: acct_t'(req_acct[slice]),
            slice: SLICE_ID_W'(slice),
            mshr: req_mshr[slice],
            atom_op: atom_op_e'(req_atom_op[slice]),
            atom_wide: req_atom_wide[slice],
            atom_offset: req_atom_offset[slice]
        };
    assign req_ready[slice] = lreq_has_room(xbar_slice_lreq_room[slice], cfg, slice_xbar_lreq[slice]);

    assign fill_valid[slice] = xbar_slice_fill_valid[slice];
    assign fill_slice[slice] = xbar_slice_fill[slice].slice;
    assign fill_mshr[slice] = xbar_slice_fill[slice].mshr;
    assign fill_status[slice] = xbar_slice_fill[slice].status;
    assign fill_data[slice] = xbar_slice_fill[slice].data;
    assign slice_xbar_fill_ready[slice] = fill_ready[slice];
  end

  bth_xbar_lreq #(
      .NUM_SLICES (NUM_SLICES),
      .NUM_LINKS  (NUM_LINKS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_xbar_lreq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .slice_xbar_lreq_valid(slice_xbar_lreq_valid),
      .slice_xbar_lreq      (slice_xbar_lreq),
      .xbar_slice_lreq_room (xbar_slice_lreq_room),
      .xbar_link_lreq_valid (xbar_link_lreq_valid),
      .xbar_link_lreq       (xbar_link_lreq),
      .xbar_link_lreq_stamp (xbar_link_lreq_stamp),
      .link_xbar_lreq_ready (link_xbar_lreq_ready),
      .link_xbar_lreq_stamp (link_xbar_lreq_stamp)
  );

  // Links
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    link_msg_t       rd_msg;
    link_msg_t       wr_msg;
    link_msg_t       cmp_msg;
    link_msg_t       hcmp_msg;
    link_msg_t       inb_hreq;
    link_msg_t       inb_hcmp;
    link_msg_t       hreq_msg;
    link_err_t       err;
    logic            scope_ack_valid;
    link_scope_ack_t scope_ack;

    always_comb begin
      cmp_msg      = '0;
      cmp_msg.op   = link_op_e'(cmp_op[link]);
      cmp_msg.tag  = cmp_tag[link];
      cmp_msg.data = cmp_data[link];
    end

    always_comb begin
      hreq_msg           = '0;
      hreq_msg.op        = link_op_e'(hreq_op[link]);
      hreq_msg.tag       = hreq_tag[link];
      hreq_msg.line_addr = hreq_line[link];
      hreq_msg.mask      = hreq_mask[link];
      hreq_msg.data      = hreq_data[link];
      inb_hcmp           = '0;
      inb_hcmp.op        = link_op_e'(inb_hcmp_op[link]);
      inb_hcmp.tag       = inb_hcmp_tag[link];
      inb_hcmp.mask      = inb_hcmp_mask[link];
      inb_hcmp.data      = inb_hcmp_data[link];
    end

    bth_link #(
        .LINK_ID   (link),
        .NUM_SLICES(NUM_SLICES)
    ) u_link (
        .clk                 (clk),
        .rst_n               (rst_n),
        .cfg                 (cfg),
        .init_done           (init_done),
        .xbar_link_lreq_valid(xbar_link_lreq_valid[link]),
        .xbar_link_lreq      (xbar_link_lreq[link]),
        .xbar_link_lreq_stamp(xbar_link_lreq_stamp[link]),
        .link_xbar_lreq_ready(link_xbar_lreq_ready[link]),
        .link_xbar_lreq_stamp(link_xbar_lreq_stamp[link]),
        .link_xbar_fill_valid(link_xbar_fill_valid[link]),
        .link_xbar_fill      (link_xbar_fill[link]),
        .xbar_link_fill_ready(xbar_link_fill_ready[link]),
        .link_scope_ack_valid(scope_ack_valid),
        .link_scope_ack      (scope_ack),
        .link_inb_hreq_valid (inb_hreq_valid[link]),
        .link_inb_hreq       (inb_hreq),
        .inb_link_hreq_ready (inb_hreq_ready[link]),
        .inb_link_hcmp_valid (inb_hcmp_valid[link]),
        .inb_link_hcmp       (inb_hcmp),
        .link_inb_hcmp_ready (inb_hcmp_ready[link]),
        .bth_link_rd_valid   (rd_valid[link]),
        .bth_link_rd_msg     (rd_msg),
        .bth_link_wr_valid   (wr_valid[link]),
        .bth_link_wr_msg     (wr_msg),
        .bth_link_hcmp_valid (hcmp_valid[link]),
        .bth_link_hcmp_msg   (hcmp_msg),
        .link_bth_rd_credit  (rd_credit[link]),
        .link_bth_wr_credit  (wr_credit[link]),
        .link_bth_hcmp_credit(hcmp_credit[link]),
        .link_bth_cmp_valid  (cmp_valid[link]),
        .link_bth_cmp_msg    (cmp_msg),
        .link_bth_hreq_valid (hreq_valid[link]),
        .link_bth_hreq_msg   (hreq_msg),
        .bth_link_cmp_credit (cmp_credit[link]),
        .bth_link_hreq_credit(hreq_credit[link]),
        .link_ctrl_up        (link_up[link]),
        .link_ctrl_err_valid (err_valid[link]),
        .link_ctrl_err       (err),
        .link_ctrl_drop_count(drop_count[link])
    );

    assign ack_valid[link] = scope_ack_valid;
    assign ack_acct[link] = scope_ack.acct;
    assign ack_status[link] = scope_ack.status;

    assign rd_op[link] = rd_msg.op;
    assign rd_tag[link] = rd_msg.tag;
    assign rd_line[link] = rd_msg.line_addr;
    assign rd_ctx[link] = rd_msg.ctx;
    assign rd_data_low[link] = rd_msg.data[31:0];

    assign wr_op[link] = wr_msg.op;
    assign wr_tag[link] = wr_msg.tag;
    assign wr_line[link] = wr_msg.line_addr;
    assign wr_mask[link] = wr_msg.mask;
    assign wr_data[link] = wr_msg.data;
    assign wr_poison[link] = wr_msg.poison;
    assign wr_ctx[link] = wr_msg.ctx;
    assign wr_atom_op[link] = wr_msg.atom_op;
    assign wr_atom_wide[link] = wr_msg.atom_wide;
    assign wr_atom_offset[link] = wr_msg.atom_offset;

    assign hcmp_op[link] = hcmp_msg.op;
    assign hcmp_tag[link] = hcmp_msg.tag;
    assign hcmp_mask[link] = hcmp_msg.mask;
    assign hcmp_data[link] = hcmp_msg.data;

    assign inb_hreq_op[link] = inb_hreq.op;
    assign inb_hreq_tag[link] = inb_hreq.tag;
    assign inb_hreq_line[link] = inb_hreq.line_addr;
    assign inb_hreq_mask[link] = inb_hreq.mask;
    assign inb_hreq_data[link] = inb_hreq.data;

    assign err_type[link] = err.type_code;
    assign err_status[link] = err.status;
    assign err_ctx[link] = err.ctx;
    assign err_line[link] = err.line_addr;

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_head
      assign head_valid[link][slice] = xbar_link_lreq_valid[link][slice];
      assign head_ready[link][slice] = link_xbar_lreq_ready[link][slice];
    end

    // Fields the harness does not look at
    logic unused_outputs;
    assign unused_outputs = ^{inb_hreq, hcmp_msg, rd_msg, wr_msg, err};
  end

  bth_xbar_fill #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_LINKS (NUM_LINKS)
  ) u_xbar_fill (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_xbar_fill_valid (link_xbar_fill_valid),
      .link_xbar_fill       (link_xbar_fill),
      .xbar_link_fill_ready (xbar_link_fill_ready),
      .xbar_slice_fill_valid(xbar_slice_fill_valid),
      .xbar_slice_fill      (xbar_slice_fill),
      .slice_xbar_fill_ready(slice_xbar_fill_ready)
  );

endmodule
