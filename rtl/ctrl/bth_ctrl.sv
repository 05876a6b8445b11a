// Control unit: APB4 registers, the command queue to the scope engine, the
// completion queue back from it, first-error capture and the interrupt. Every
// access completes in its first access phase, with read data and PSLVERR
// decoded from the address in that cycle. The configuration registers drive
// cfg straight from their flops, so every unit sees one value per cycle.
module bth_ctrl
  import bth_pkg::*;
  import bth_ctrl_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = BUILD_PORTS,
    parameter int unsigned NUM_SLICES = BUILD_SLICES,
    parameter int unsigned NUM_LINKS  = BUILD_LINKS,
    parameter int unsigned NUM_CTX    = BUILD_CTX
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    // Register port
    input  logic                                                          apb_bth_psel,
    input  logic                                                          apb_bth_penable,
    input  logic                                                          apb_bth_pwrite,
    input  logic       [  APB_ADDR_W-1:0]                                 apb_bth_paddr,
    input  logic       [  APB_DATA_W-1:0]                                 apb_bth_pwdata,
    input  logic       [APB_DATA_W/8-1:0]                                 apb_bth_pstrb,
    input  logic       [             2:0]                                 apb_bth_pprot,
    output logic                                                          bth_apb_pready,
    output logic       [  APB_DATA_W-1:0]                                 bth_apb_prdata,
    output logic                                                          bth_apb_pslverr,
    output logic                                                          bth_irq,
    // Configuration
    output cfg_t                                                          cfg,
    // Status
    input  logic                                                          init_done,
    input  logic       [   NUM_LINKS-1:0]                                 link_ctrl_up,
    input  logic       [   NUM_LINKS-1:0]                                 link_ctrl_err_valid,
    input  link_err_t  [   NUM_LINKS-1:0]                                 link_ctrl_err,
    input  logic       [   NUM_LINKS-1:0][bth_link_pkg::DROP_COUNT_W-1:0] link_ctrl_drop_count,
    input  logic                                                          inb_ctrl_err_valid,
    input  link_err_t                                                     inb_ctrl_err,
    // Scope engine
    output logic                                                          ctrl_scope_cmd_valid,
    output scope_cmd_t                                                    ctrl_scope_cmd,
    input  logic                                                          scope_ctrl_cmd_ready,
    input  logic                                                          scope_ctrl_cmpl_valid,
    input  cmpl_t                                                         scope_ctrl_cmpl,
    output logic                                                          ctrl_scope_cmpl_ready
);

  localparam int unsigned NUM_SOURCES = NUM_LINKS + 1;
  localparam int unsigned DROP_COUNT_W = bth_link_pkg::DROP_COUNT_W;
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_FLOOR = TIMEOUT_W'(bth_link_pkg::TIMEOUT_MIN);

  // APB access
  logic                             ready_q;
  logic                             access;
  logic                             write_access;
  logic                             read_access;
  logic                             known;
  logic                             readable;
  logic                             writable;
  reg_data_t                        read_value;
  reg_data_t                        write_value;
  reg_data_t                        clear_value;

  // Staged command
  cmd_op_t                          cmd_op_q;
  line_addr_t                       cmd_base_q;
  logic         [             31:0] cmd_len_q;

  // Configuration
  logic         [       PAGE_W-1:0] host_base_q;
  logic         [       PAGE_W-1:0] host_limit_q;
  logic                             map_split_q;
  logic         [              4:0] ilv_bit_q;
  logic         [       PAGE_W-1:0] split_page_q;
  logic         [    TIMEOUT_W-1:0] timeout_q;
  logic         [              1:0] scrub_q;
  logic         [    TIMEOUT_W-1:0] timeout_written;

  // Queues
  logic                             doorbell;
  logic                             cmd_push_ready;
  logic                             cmd_drop;
  scope_cmd_t                       cmd_entry;
  logic         [QUEUE_COUNT_W-1:0] cmd_count;
  logic                             cmd_full;
  logic                             cmd_empty;
  logic                             cmd_stored_valid;
  logic                             cmd_issue;
  logic         [QUEUE_COUNT_W-1:0] cmpl_room_q;
  logic                             cmpl_pop;
  logic                             cmpl_valid;
  cmpl_t                            cmpl_head;
  logic         [QUEUE_COUNT_W-1:0] cmpl_count;
  logic                             cmpl_full;
  logic                             cmpl_empty;

  // Errors and interrupt
  logic         [  NUM_SOURCES-1:0] err_report_valid;
  link_err_t    [  NUM_SOURCES-1:0] err_report;
  logic         [  NUM_SOURCES-1:0] err_report_link;
  logic                             err_clear_captured;
  logic                             err_clear_more;
  logic                             err_clear_dropped;
  logic                             err_captured;
  logic                             err_more;
  err_capture_t                     err_info;
  logic         [             31:0] poison_count;
  line_addr_t                       poison_line_addr;
  logic                             err_irq_error;
  logic                             err_irq_poison;
  logic                             dropped_q;
  logic         [        IRQ_W-1:1] irq_status_q;
  logic         [        IRQ_W-1:1] irq_event;
  logic         [        IRQ_W-1:1] irq_clear;
  logic         [        IRQ_W-1:0] irq_status;
  logic         [        IRQ_W-1:0] irq_mask_q;
  logic         [             31:0] drop_count_word;
  logic         [              1:0] link_up_word;

  // ---------------------------------------------------------------------------
  // APB handshake
  // ---------------------------------------------------------------------------
  // Ready rises in the first cycle after the synchronized reset, so that no
  // access is taken while the unit is held in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign access = apb_bth_psel && apb_bth_penable && ready_q;
  assign write_access = access && apb_bth_pwrite;
  assign read_access = access && !apb_bth_pwrite;

  // ---------------------------------------------------------------------------
  // Read values and decode
  // ---------------------------------------------------------------------------
  always_comb begin
    drop_count_word = '0;
    link_up_word = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      drop_count_word[DROP_COUNT_W*link+:DROP_COUNT_W] = link_ctrl_drop_count[link];
      link_up_word[link] = link_ctrl_up[link];
    end
  end

  always_comb begin
    irq_status = '0;
    irq_status[IRQ_W-1:1] = irq_status_q;
    irq_status[IRQ_CMPL] = !cmpl_empty;
  end

  always_comb begin
    read_value = '0;
    known = 1'b1;
    readable = 1'b1;
    writable = 1'b1;
    unique case (apb_bth_paddr)
      REG_ID: begin
        read_value[7:0] = ID_VERSION;
        read_value[11:8] = 4'(NUM_PORTS);
        read_value[15:12] = 4'(NUM_SLICES);
        read_value[19:16] = 4'(NUM_LINKS);
        read_value[24:20] = 5'(NUM_CTX);
        writable = 1'b0;
      end
      REG_STATUS: begin
        read_value[0] = init_done;
        read_value[2:1] = link_up_word;
        read_value[8] = cmd_full;
        read_value[22:16] = QUEUE_COUNT_W'(CMD_QUEUE_DEPTH) - cmd_count;
        read_value[30:24] = cmpl_count;
        writable = 1'b0;
      end
      REG_CMD_OP: begin
        read_value[1:0] = cmd_op_q.op;
        read_value[4] = cmd_op_q.all;
        read_value[11:8] = cmd_op_q.ctx;
        read_value[16] = cmd_op_q.system;
        read_value[31:24] = cmd_op_q.tag;
      end
      REG_CMD_BASE_LO: read_value = {cmd_base_q[LINE_LO_W-1:0], LINE_OFFSET_W'(0)};
      REG_CMD_BASE_HI: read_value[ADDR_HI_W-1:0] = cmd_base_q[LINE_ADDR_W-1:LINE_LO_W];
      REG_CMD_LEN: read_value = cmd_len_q;
      REG_CMD_DOORBELL: readable = 1'b0;
      REG_CMPL_DATA: begin
        if (cmpl_valid) begin
          read_value[31] = 1'b1;
          read_value[25:24] = cmpl_head.status;
          read_value[23:16] = cmpl_head.tag;
          read_value[15:0] = cmpl_head.lines;
        end
        writable = 1'b0;
      end
      REG_HOST_BASE_LO: read_value[31:12] = host_base_q[PAGE_LO_W-1:0];
      REG_HOST_BASE_HI: read_value[ADDR_HI_W-1:0] = host_base_q[PAGE_W-1:PAGE_LO_W];
      REG_HOST_LIMIT_LO: read_value[31:12] = host_limit_q[PAGE_LO_W-1:0];
      REG_HOST_LIMIT_HI: read_value[ADDR_HI_W-1:0] = host_limit_q[PAGE_W-1:PAGE_LO_W];
      REG_MAP_CTRL: begin
        read_value[0] = map_split_q;
        read_value[12:8] = ilv_bit_q;
      end
      REG_SPLIT_LO: read_value[31:12] = split_page_q[PAGE_LO_W-1:0];
      REG_SPLIT_HI: read_value[ADDR_HI_W-1:0] = split_page_q[PAGE_W-1:PAGE_LO_W];
      REG_TIMEOUT: read_value[TIMEOUT_W-1:0] = timeout_q;
      REG_SCRUB: read_value[1:0] = scrub_q;
      REG_ERR_STATUS: read_value[ERR_STATUS_W-1:0] = {dropped_q, err_more, err_captured};
      REG_ERR_INFO: begin
        read_value[3:0] = err_info.type_code;
        read_value[4] = err_info.link;
        read_value[11:8] = err_info.ctx;
        read_value[17:16] = err_info.status;
        writable = 1'b0;
      end
      REG_ERR_ADDR_LO: begin
        read_value = {err_info.line_addr[LINE_LO_W-1:0], LINE_OFFSET_W'(0)};
        writable   = 1'b0;
      end
      REG_ERR_ADDR_HI: begin
        read_value[ADDR_HI_W-1:0] = err_info.line_addr[LINE_ADDR_W-1:LINE_LO_W];
        writable = 1'b0;
      end
      REG_POISON_COUNT: begin
        read_value = poison_count;
        writable   = 1'b0;
      end
      REG_POISON_ADDR_LO: begin
        read_value = {poison_line_addr[LINE_LO_W-1:0], LINE_OFFSET_W'(0)};
        writable   = 1'b0;
      end
      REG_POISON_ADDR_HI: begin
        read_value[ADDR_HI_W-1:0] = poison_line_addr[LINE_ADDR_W-1:LINE_LO_W];
        writable = 1'b0;
      end
      REG_DROP_COUNT: begin
        read_value = drop_count_word;
        writable   = 1'b0;
      end
      REG_IRQ_STATUS: read_value[IRQ_W-1:0] = irq_status;
      REG_IRQ_MASK: read_value[IRQ_W-1:0] = irq_mask_q;
      default: begin
        known = 1'b0;
        readable = 1'b0;
        writable = 1'b0;
      end
    endcase
  end

  assign write_value = strobe_merge(read_value, apb_bth_pwdata, apb_bth_pstrb);

  // Refused accesses read 0 with PSLVERR, and so does a doorbell that finds
  // the queue full
  assign bth_apb_pready = ready_q;
  assign bth_apb_pslverr = access && (!known || (apb_bth_pwrite ? !writable : !readable) || cmd_drop);
  assign bth_apb_prdata = (read_access && readable) ? read_value : '0;

  // W1C registers clear the strobed bits written as 1
  assign clear_value = strobe_merge('0, apb_bth_pwdata, apb_bth_pstrb);

  function automatic logic write_of(logic write_now, reg_addr_t address, reg_addr_t register);
    return write_now && address == register;
  endfunction

  // ---------------------------------------------------------------------------
  // Staged command
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_op_q <= '0;
    end else if (write_of(write_access, apb_bth_paddr, REG_CMD_OP)) begin
      cmd_op_q <= '{
          tag: write_value[31:24],
          system: write_value[16],
          ctx: write_value[11:8],
          all: write_value[4],
          op: scope_op_e'(write_value[1:0])
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_base_q <= '0;
    end else if (write_of(write_access, apb_bth_paddr, REG_CMD_BASE_LO)) begin
      cmd_base_q[LINE_LO_W-1:0] <= write_value[31:LINE_OFFSET_W];
    end else if (write_of(write_access, apb_bth_paddr, REG_CMD_BASE_HI)) begin
      cmd_base_q[LINE_ADDR_W-1:LINE_LO_W] <= write_value[ADDR_HI_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_len_q <= '0;
    end else if (write_of(write_access, apb_bth_paddr, REG_CMD_LEN)) begin
      cmd_len_q <= write_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_base_q <= CFG_RESET.host_base;
    end else if (write_of(write_access, apb_bth_paddr, REG_HOST_BASE_LO)) begin
      host_base_q[PAGE_LO_W-1:0] <= write_value[31:12];
    end else if (write_of(write_access, apb_bth_paddr, REG_HOST_BASE_HI)) begin
      host_base_q[PAGE_W-1:PAGE_LO_W] <= write_value[ADDR_HI_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_limit_q <= CFG_RESET.host_limit;
    end else if (write_of(write_access, apb_bth_paddr, REG_HOST_LIMIT_LO)) begin
      host_limit_q[PAGE_LO_W-1:0] <= write_value[31:12];
    end else if (write_of(write_access, apb_bth_paddr, REG_HOST_LIMIT_HI)) begin
      host_limit_q[PAGE_W-1:PAGE_LO_W] <= write_value[ADDR_HI_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_split_q <= CFG_RESET.map_split;
      ilv_bit_q   <= CFG_RESET.ilv_bit;
    end else if (write_of(write_access, apb_bth_paddr, REG_MAP_CTRL)) begin
      map_split_q <= write_value[0];
      ilv_bit_q   <= write_value[12:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_page_q <= CFG_RESET.split_page;
    end else if (write_of(write_access, apb_bth_paddr, REG_SPLIT_LO)) begin
      split_page_q[PAGE_LO_W-1:0] <= write_value[31:12];
    end else if (write_of(write_access, apb_bth_paddr, REG_SPLIT_HI)) begin
      split_page_q[PAGE_W-1:PAGE_LO_W] <= write_value[ADDR_HI_W-1:0];
    end
  end

  // The floor is applied as the value is written, so TIMEOUT reads back
  // what the links use
  assign timeout_written = (write_value[TIMEOUT_W-1:0] < TIMEOUT_FLOOR) ? TIMEOUT_FLOOR
      : write_value[TIMEOUT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= CFG_RESET.timeout;
    end else if (write_of(write_access, apb_bth_paddr, REG_TIMEOUT)) begin
      timeout_q <= timeout_written;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_q <= CFG_RESET.scrub_share;
    end else if (write_of(write_access, apb_bth_paddr, REG_SCRUB)) begin
      scrub_q <= write_value[1:0];
    end
  end

  assign cfg = '{
          scrub_share: scrub_q,
          host_base: host_base_q,
          host_limit: host_limit_q,
          map_split: map_split_q,
          ilv_bit: ilv_bit_q,
          split_page: split_page_q,
          timeout: timeout_q
      };

  // ---------------------------------------------------------------------------
  // Command queue
  // ---------------------------------------------------------------------------
  assign doorbell = write_of(write_access, apb_bth_paddr, REG_CMD_DOORBELL);
  assign cmd_drop = doorbell && !cmd_push_ready;

  assign cmd_entry = '{
          op: cmd_op_q.op,
          all: cmd_op_q.all,
          ctx: cmd_op_q.ctx,
          scope: cmd_op_q.system ? SCOPE_SYS : SCOPE_DEV,
          tag: cmd_op_q.tag,
          base: cmd_base_q,
          len_lines: cmd_len_q
      };

  // 64 commands of 91 bits, so the body sits in a register-file macro
  bth_fifo #(
      .WIDTH($bits(scope_cmd_t)),
      .DEPTH(CMD_QUEUE_DEPTH)
  ) u_cmd_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(doorbell),
      .push_ready(cmd_push_ready),
      .push_data (cmd_entry),
      .pop_valid (cmd_stored_valid),
      .pop_ready (scope_ctrl_cmd_ready),
      .pop_data  (ctrl_scope_cmd),
      .count     (cmd_count),
      .full      (cmd_full),
      .empty     (cmd_empty)
  );

  // A command goes to the scope engine only with a completion-queue entry
  // reserved for it. Otherwise finished commands that can't post would hold
  // release slots, and shader fences would wait on software reading CMPL_DATA.
  assign ctrl_scope_cmd_valid = cmd_stored_valid && cmpl_room_q != '0;
  assign cmd_issue = ctrl_scope_cmd_valid && scope_ctrl_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmpl_room_q <= QUEUE_COUNT_W'(CMPL_QUEUE_DEPTH);
    end else if (cmd_issue || (cmpl_pop && cmpl_valid)) begin
      cmpl_room_q <= cmpl_room_q - QUEUE_COUNT_W'(cmd_issue) + QUEUE_COUNT_W'(cmpl_pop && cmpl_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Completion queue
  // ---------------------------------------------------------------------------
  assign cmpl_pop = read_access && apb_bth_paddr == REG_CMPL_DATA;

  // Its 1,664 bits are under the flop limit, but one register-file macro
  // takes less area than that many flops
  bth_fifo #(
      .WIDTH        ($bits(cmpl_t)),
      .DEPTH        (CMPL_QUEUE_DEPTH),
      .FLOP_MAX_BITS(0)
  ) u_cmpl_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(scope_ctrl_cmpl_valid),
      .push_ready(ctrl_scope_cmpl_ready),
      .push_data (scope_ctrl_cmpl),
      .pop_valid (cmpl_valid),
      .pop_ready (cmpl_pop),
      .pop_data  (cmpl_head),
      .count     (cmpl_count),
      .full      (cmpl_full),
      .empty     (cmpl_empty)
  );

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      err_report_valid[link] = link_ctrl_err_valid[link];
      err_report[link] = link_ctrl_err[link];
      err_report_link[link] = 1'(link);
    end
    err_report_valid[NUM_LINKS] = inb_ctrl_err_valid;
    // A stray answer on the host-access master has no context or line
    err_report[NUM_LINKS] = '{
        type_code: inb_ctrl_err.type_code,
        status: inb_ctrl_err.status,
        ctx: '0,
        line_addr: '0
    };
    err_report_link[NUM_LINKS] = 1'b0;
  end

  assign err_clear_captured = write_of(
      write_access, apb_bth_paddr, REG_ERR_STATUS
  ) && clear_value[ERR_CAPTURED];
  assign err_clear_more = write_of(
      write_access, apb_bth_paddr, REG_ERR_STATUS
  ) && clear_value[ERR_MORE];
  assign err_clear_dropped = write_of(
      write_access, apb_bth_paddr, REG_ERR_STATUS
  ) && clear_value[ERR_CMD_DROPPED];

  bth_ctrl_err #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_err (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .err_report_valid      (err_report_valid),
      .err_report            (err_report),
      .err_report_link       (err_report_link),
      .reg_err_clear_captured(err_clear_captured),
      .reg_err_clear_more    (err_clear_more),
      .err_captured          (err_captured),
      .err_more              (err_more),
      .err_info              (err_info),
      .poison_count          (poison_count),
      .poison_line_addr      (poison_line_addr),
      .err_irq_error         (err_irq_error),
      .err_irq_poison        (err_irq_poison)
  );

  // A drop in the cycle of a clearing write sets the bit again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= 1'b0;
    end else if (cmd_drop || err_clear_dropped) begin
      dropped_q <= cmd_drop;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_ERROR] = err_irq_error;
    irq_event[IRQ_POISON] = err_irq_poison;
    irq_event[IRQ_CMD_DROPPED] = cmd_drop;
  end

  assign irq_clear = write_of(
      write_access, apb_bth_paddr, REG_IRQ_STATUS
  ) ? clear_value[IRQ_W-1:1] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (irq_event != '0 || irq_clear != '0) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_mask_q <= '0;
    end else if (write_of(write_access, apb_bth_paddr, REG_IRQ_MASK)) begin
      irq_mask_q <= write_value[IRQ_W-1:0];
    end
  end

  assign bth_irq = |(irq_status & irq_mask_q);

  // PPROT is not checked, the host report's context and line are dropped,
  // and the queue flags below are read only by the bound checker
  logic unused_inputs;
  assign unused_inputs = ^{apb_bth_pprot, inb_ctrl_err.ctx, inb_ctrl_err.line_addr, cmd_empty, cmpl_full};

endmodule
