// Register map of the control unit
package bth_ctrl_pkg;

  import bth_pkg::*;

  localparam int unsigned CMD_QUEUE_DEPTH = 64;
  localparam int unsigned CMPL_QUEUE_DEPTH = 64;
  localparam int unsigned QUEUE_COUNT_W = $clog2(CMD_QUEUE_DEPTH + 1);  // 7
  localparam logic [7:0] ID_VERSION = 8'h02;

  typedef logic [APB_ADDR_W-1:0] reg_addr_t;
  typedef logic [APB_DATA_W-1:0] reg_data_t;
  typedef logic [APB_DATA_W/8-1:0] reg_strb_t;

  // Offsets
  localparam reg_addr_t REG_ID = 12'h000;
  localparam reg_addr_t REG_STATUS = 12'h004;
  localparam reg_addr_t REG_CMD_OP = 12'h010;
  localparam reg_addr_t REG_CMD_BASE_LO = 12'h014;
  localparam reg_addr_t REG_CMD_BASE_HI = 12'h018;
  localparam reg_addr_t REG_CMD_LEN = 12'h01C;
  localparam reg_addr_t REG_CMD_DOORBELL = 12'h020;
  localparam reg_addr_t REG_CMPL_DATA = 12'h030;
  localparam reg_addr_t REG_HOST_BASE_LO = 12'h040;
  localparam reg_addr_t REG_HOST_BASE_HI = 12'h044;
  localparam reg_addr_t REG_HOST_LIMIT_LO = 12'h048;
  localparam reg_addr_t REG_HOST_LIMIT_HI = 12'h04C;
  localparam reg_addr_t REG_MAP_CTRL = 12'h050;
  localparam reg_addr_t REG_SPLIT_LO = 12'h054;
  localparam reg_addr_t REG_SPLIT_HI = 12'h058;
  localparam reg_addr_t REG_TIMEOUT = 12'h060;
  localparam reg_addr_t REG_SCRUB = 12'h064;
  localparam reg_addr_t REG_ERR_STATUS = 12'h080;
  localparam reg_addr_t REG_ERR_INFO = 12'h084;
  localparam reg_addr_t REG_ERR_ADDR_LO = 12'h088;
  localparam reg_addr_t REG_ERR_ADDR_HI = 12'h08C;
  localparam reg_addr_t REG_POISON_COUNT = 12'h090;
  localparam reg_addr_t REG_POISON_ADDR_LO = 12'h094;
  localparam reg_addr_t REG_POISON_ADDR_HI = 12'h098;
  localparam reg_addr_t REG_DROP_COUNT = 12'h0A0;
  localparam reg_addr_t REG_IRQ_STATUS = 12'h0C0;
  localparam reg_addr_t REG_IRQ_MASK = 12'h0C4;

  // ERR_STATUS bits
  localparam int unsigned ERR_CAPTURED = 0;
  localparam int unsigned ERR_MORE = 1;
  localparam int unsigned ERR_CMD_DROPPED = 2;
  localparam int unsigned ERR_STATUS_W = 3;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_CMPL = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_POISON = 2;
  localparam int unsigned IRQ_CMD_DROPPED = 3;
  localparam int unsigned IRQ_W = 4;

  // Line and page addresses split into a low and a high register
  localparam int unsigned LINE_LO_W = 32 - LINE_OFFSET_W;  // address bits 31:6
  localparam int unsigned PAGE_LO_W = 20;  // address bits 31:12
  localparam int unsigned ADDR_HI_W = ADDR_W - 32;  // address bits 47:32

  // Captured error, as ERR_INFO and ERR_ADDR show it
  typedef struct packed {
    link_err_type_e type_code;
    logic           link;
    ctx_t           ctx;
    cmpl_status_e   status;
    line_addr_t     line_addr;
  } err_capture_t;

  // Staged command, as CMD_OP holds it
  typedef struct packed {
    logic [CMD_TAG_W-1:0] tag;
    logic                 system;
    ctx_t                 ctx;
    logic                 all;
    scope_op_e            op;
  } cmd_op_t;

  // A write merged under PSTRB
  function automatic reg_data_t strobe_merge(reg_data_t old_value, reg_data_t new_value,
                                             reg_strb_t strobe);
    reg_data_t merged;
    for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

endpackage
