// Flat-port wrapper of the scope engine for the C++ testbench
module bth_scope_tb
  import bth_pkg::*;
#(
    parameter int unsigned NUM_SLICES = BUILD_SLICES,
    parameter int unsigned NUM_LINKS = BUILD_LINKS,
    parameter int unsigned NUM_CTX = BUILD_CTX
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Scope-operation port
    input  logic                                    sop_valid,
    input  logic [            1:0]                  sop_op,
    input  logic                                    sop_all,
    input  logic [      CTX_W-1:0]                  sop_ctx,
    input  logic [            1:0]                  sop_scope,
    input  logic [  CMD_TAG_W-1:0]                  sop_tag,
    output logic                                    sop_ready,
    output logic                                    sop_cmpl_valid,
    output logic [  CMD_TAG_W-1:0]                  sop_cmpl_tag,
    output logic [            1:0]                  sop_cmpl_status,
    output logic [    LINES_W-1:0]                  sop_cmpl_lines,
    input  logic                                    sop_cmpl_ready,
    // Command queue
    input  logic                                    cmd_valid,
    input  logic [            1:0]                  cmd_op,
    input  logic                                    cmd_all,
    input  logic [      CTX_W-1:0]                  cmd_ctx,
    input  logic [            1:0]                  cmd_scope,
    input  logic [  CMD_TAG_W-1:0]                  cmd_tag,
    input  logic [LINE_ADDR_W-1:0]                  cmd_base,
    input  logic [           31:0]                  cmd_len,
    output logic                                    cmd_ready,
    output logic                                    cmd_cmpl_valid,
    output logic [  CMD_TAG_W-1:0]                  cmd_cmpl_tag,
    output logic [            1:0]                  cmd_cmpl_status,
    output logic [    LINES_W-1:0]                  cmd_cmpl_lines,
    input  logic                                    cmd_cmpl_ready,
    // Broadcast
    output logic                                    ctl_pass_start,
    output logic [    MAX_CTX-1:0]                  ctl_pass_ctx,
    output logic                                    ctl_pass_all,
    output logic [    MAX_CTX-1:0]                  ctl_epoch,
    output logic                                    ctl_epoch_shared,
    output logic                                    ctl_gen_bump,
    output logic                                    ctl_scrub_due,
    output logic                                    ctl_scrub_urgent,
    // Range walk
    output logic [ NUM_SLICES-1:0]                  inv_valid,
    output logic [ NUM_SLICES-1:0]                  inv_by_set,
    output logic [ NUM_SLICES-1:0][LINE_ADDR_W-1:0] inv_line,
    output logic [ NUM_SLICES-1:0][LINE_ADDR_W-1:0] inv_base,
    output logic [ NUM_SLICES-1:0][LINE_ADDR_W-1:0] inv_limit,
    input  logic [ NUM_SLICES-1:0]                  inv_ready,
    // Slice increments, pass done and status
    input  logic [ NUM_SLICES-1:0]                  inc_valid,
    input  logic [ NUM_SLICES-1:0]                  inc_shared,
    input  logic [ NUM_SLICES-1:0][      CTX_W-1:0] inc_ctx,
    input  logic [ NUM_SLICES-1:0]                  inc_epoch,
    input  logic [ NUM_SLICES-1:0]                  inc_from_pass,
    input  logic [ NUM_SLICES-1:0]                  inc_from_inv,
    input  logic [ NUM_SLICES-1:0]                  pass_done,
    input  logic [ NUM_SLICES-1:0]                  stat_init_done,
    input  logic [ NUM_SLICES-1:0][    MAX_CTX-1:0] stat_ctx_clean,
    input  logic [ NUM_SLICES-1:0]                  stat_shared_clean,
    input  logic [ NUM_SLICES-1:0][      GEN_W-1:0] stat_gen,
    input  logic [ NUM_SLICES-1:0]                  stat_scrub_wrap,
    input  logic [ NUM_SLICES-1:0][      GEN_W-1:0] stat_scrub_gen,
    input  logic [ NUM_SLICES-1:0]                  stat_mshr_live,
    input  logic [ NUM_SLICES-1:0][      GEN_W-1:0] stat_mshr_oldest_gen,
    input  logic [ NUM_SLICES-1:0]                  stat_inv_idle,
    // Link acknowledgements
    input  logic [  NUM_LINKS-1:0]                  ack_valid,
    input  logic [  NUM_LINKS-1:0]                  ack_shared,
    input  logic [  NUM_LINKS-1:0][      CTX_W-1:0] ack_ctx,
    input  logic [  NUM_LINKS-1:0]                  ack_epoch,
    input  logic [  NUM_LINKS-1:0][            1:0] ack_status
);

  scope_op_t       sop_op_packed;
  scope_cmd_t      cmd_packed;
  cmpl_t           sop_cmpl_packed;
  cmpl_t           cmd_cmpl_packed;
  scope_slice_t    ctl;
  logic            inv_valid_array [NUM_SLICES];
  inv_op_t         inv_array       [NUM_SLICES];
  logic            inv_ready_array [NUM_SLICES];
  logic            inc_valid_array [NUM_SLICES];
  acct_inc_t       inc_array       [NUM_SLICES];
  logic            pass_done_array [NUM_SLICES];
  slice_scope_t    stat_array      [NUM_SLICES];
  logic            ack_valid_array [ NUM_LINKS];
  link_scope_ack_t ack_array       [ NUM_LINKS];

  assign sop_op_packed = '{
          op: scope_op_e'(sop_op),
          all: sop_all,
          ctx: sop_ctx,
          scope: scope_e'(sop_scope),
          tag: sop_tag
      };
  assign cmd_packed = '{
          op: scope_op_e'(cmd_op),
          all: cmd_all,
          ctx: cmd_ctx,
          scope: scope_e'(cmd_scope),
          tag: cmd_tag,
          base: cmd_base,
          len_lines: cmd_len
      };

  assign sop_cmpl_tag = sop_cmpl_packed.tag;
  assign sop_cmpl_status = sop_cmpl_packed.status;
  assign sop_cmpl_lines = sop_cmpl_packed.lines;
  assign cmd_cmpl_tag = cmd_cmpl_packed.tag;
  assign cmd_cmpl_status = cmd_cmpl_packed.status;
  assign cmd_cmpl_lines = cmd_cmpl_packed.lines;

  assign ctl_pass_start = ctl.pass_start;
  assign ctl_pass_ctx = ctl.pass_ctx;
  assign ctl_pass_all = ctl.pass_all;
  assign ctl_epoch = ctl.epoch;
  assign ctl_epoch_shared = ctl.epoch_shared;
  assign ctl_gen_bump = ctl.gen_bump;
  assign ctl_scrub_due = ctl.scrub_due;
  assign ctl_scrub_urgent = ctl.scrub_urgent;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign inv_valid[s] = inv_valid_array[s];
    assign inv_by_set[s] = inv_array[s].by_set;
    assign inv_line[s] = inv_array[s].line_addr;
    assign inv_base[s] = inv_array[s].base;
    assign inv_limit[s] = inv_array[s].limit;
    assign inv_ready_array[s] = inv_ready[s];
    assign inc_valid_array[s] = inc_valid[s];
    assign inc_array[s] = '{
            acct: '{shared: inc_shared[s], ctx: inc_ctx[s], epoch: inc_epoch[s]},
            from_pass: inc_from_pass[s],
            from_inv: inc_from_inv[s]
        };
    assign pass_done_array[s] = pass_done[s];
    assign stat_array[s] = '{
            init_done: stat_init_done[s],
            ctx_clean: stat_ctx_clean[s],
            shared_clean: stat_shared_clean[s],
            gen: stat_gen[s],
            scrub_wrap: stat_scrub_wrap[s],
            scrub_gen: stat_scrub_gen[s],
            mshr_live: stat_mshr_live[s],
            mshr_oldest_gen: stat_mshr_oldest_gen[s],
            inv_idle: stat_inv_idle[s]
        };
  end

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_link
    assign ack_valid_array[l] = ack_valid[l];
    assign ack_array[l] = '{
            acct: '{shared: ack_shared[l], ctx: ack_ctx[l], epoch: ack_epoch[l]},
            status: cmpl_status_e'(ack_status[l])
        };
  end

  bth_scope #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_LINKS (NUM_LINKS),
      .NUM_CTX   (NUM_CTX)
  ) u_scope (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (CFG_RESET),
      .sop_bth_valid        (sop_valid),
      .sop_bth_op           (sop_op_packed),
      .bth_sop_ready        (sop_ready),
      .bth_sop_cmpl_valid   (sop_cmpl_valid),
      .bth_sop_cmpl         (sop_cmpl_packed),
      .sop_bth_cmpl_ready   (sop_cmpl_ready),
      .ctrl_scope_cmd_valid (cmd_valid),
      .ctrl_scope_cmd       (cmd_packed),
      .scope_ctrl_cmd_ready (cmd_ready),
      .scope_ctrl_cmpl_valid(cmd_cmpl_valid),
      .scope_ctrl_cmpl      (cmd_cmpl_packed),
      .ctrl_scope_cmpl_ready(cmd_cmpl_ready),
      .scope_slice_ctl      (ctl),
      .scope_slice_inv_valid(inv_valid_array),
      .scope_slice_inv      (inv_array),
      .slice_scope_inv_ready(inv_ready_array),
      .slice_scope_inc_valid(inc_valid_array),
      .slice_scope_inc      (inc_array),
      .slice_scope_pass_done(pass_done_array),
      .slice_scope_stat     (stat_array),
      .link_scope_ack_valid (ack_valid_array),
      .link_scope_ack       (ack_array)
  );

endmodule
