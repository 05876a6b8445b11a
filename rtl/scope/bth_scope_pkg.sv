// Types and helpers shared by the scope engine's modules
package bth_scope_pkg;

  import bth_pkg::*;

  // Outstanding writes per counter epoch. At most 2 links x 128 write trackers
  // plus the writes still queued toward the links, with room to spare.
  localparam int unsigned SCOPE_COUNT_W = 12;

  // Command slots, shared by both command sources
  localparam int unsigned SCOPE_SLOTS = 16;
  localparam int unsigned SCOPE_SLOT_W = 4;

  // We test the old epoch for zero this many cycles after a flip, which is the
  // package's settle time plus the engine's own input register.
  localparam int unsigned SCOPE_INPUT_STAGES = 1;
  localparam int unsigned SCOPE_SETTLE = FLIP_SETTLE + SCOPE_INPUT_STAGES;
  localparam int unsigned SCOPE_SETTLE_W = $clog2(SCOPE_SETTLE + 1);

  // Increments per cycle seen by one line count
  localparam int unsigned SCOPE_AMOUNT_W = $clog2(MAX_SLICES + 1);

  // One requester's hold on a counter: waiting for a flip, flipped and
  // waiting for the old epoch to drain, or drained
  typedef enum logic [1:0] {
    DRAIN_NONE    = 2'd0,
    DRAIN_REQUEST = 2'd1,
    DRAIN_FLIPPED = 2'd2,
    DRAIN_DONE    = 2'd3
  } drain_e;

  // Every flipped requester of a counter belongs to its last flip, so the
  // next drain event completes all of them at once.
  function automatic drain_e drain_next(drain_e state, logic flip, logic drain_ready);
    case (state)
      DRAIN_REQUEST: return flip ? DRAIN_FLIPPED : DRAIN_REQUEST;
      DRAIN_FLIPPED: return drain_ready ? DRAIN_DONE : DRAIN_FLIPPED;
      default:       return state;
    endcase
  endfunction

  function automatic cmpl_status_e status_worst(cmpl_status_e a, cmpl_status_e b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [LINES_W-1:0] lines_add(logic [LINES_W-1:0] lines,
                                                   logic [SCOPE_AMOUNT_W-1:0] amount);
    logic [LINES_W:0] sum;
    sum = {1'b0, lines} + (LINES_W + 1)'(amount);
    return sum[LINES_W] ? '1 : sum[LINES_W-1:0];
  endfunction

  // Command slots
  typedef enum logic [2:0] {
    SLOT_FREE   = 3'd0,
    SLOT_QUEUED = 3'd1,  // release not started
    SLOT_ACTIVE = 3'd2,  // release group or range walk running
    SLOT_BUMP   = 3'd3,  // acquire waiting for a generation bump
    SLOT_DONE   = 3'd4   // completion ready to post
  } slot_state_e;

  typedef enum logic [1:0] {
    SLOT_IMMEDIATE = 2'd0,
    SLOT_RELEASE   = 2'd1,
    SLOT_ACQUIRE   = 2'd2,
    SLOT_RANGE     = 2'd3
  } slot_kind_e;

  typedef struct packed {
    slot_state_e          state;
    slot_kind_e           kind;
    logic                 from_ctrl;
    logic [CMD_TAG_W-1:0] tag;
    logic                 all;
    ctx_t                 ctx;
    logic                 then_acquire;  // REL_ACQ
    logic                 after_all;     // accepted behind a context-ALL release
    logic                 lead;          // release accepted with none of its contexts held
    cmpl_status_e         status;
    logic [LINES_W-1:0]   lines;
  } slot_t;

endpackage
