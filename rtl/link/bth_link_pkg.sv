// Link request layer types shared by its submodules and the control unit
package bth_link_pkg;

  import bth_pkg::*;

  // Each link submodule and the control unit use their own subset
  /* verilator lint_off UNUSEDPARAM */

  // Age of a request in the link, counted in ticks of a sixteenth of the
  // timeout. Values up to 16 count ticks; a request that sees one more tick
  // is expired, and a tracker whose requester has been answered for it is
  // held in AGE_ANSWERED until its late answer arrives.
  typedef logic [4:0] age_t;

  localparam age_t AGE_NEW = 5'd0;
  localparam age_t AGE_EXPIRED = 5'd17;
  localparam age_t AGE_ANSWERED = 5'd31;
  localparam int unsigned TICKS_PER_TIMEOUT = 16;

  function automatic age_t age_advance(age_t age, logic tick);
    return (tick && age < AGE_EXPIRED) ? age + age_t'(1) : age;
  endfunction

  // An expired tracker keeps counting ticks up to AGE_OVERDUE, so that the
  // timeout engines can answer the oldest first. Ages from AGE_EXPIRED to
  // AGE_OVERDUE all count as expired.
  localparam age_t AGE_OVERDUE = 5'd21;
  localparam int unsigned OVERDUE_LEVELS = int'(AGE_OVERDUE) - int'(AGE_EXPIRED) + 1;

  function automatic age_t tracker_age_advance(age_t age, logic tick);
    return (tick && age < AGE_OVERDUE) ? age + age_t'(1) : age;
  endfunction

  function automatic logic age_expired(age_t age);
    return age >= AGE_EXPIRED && age <= AGE_OVERDUE;
  endfunction

  // Tick count stored with each slice-to-link queue entry. The age of a new
  // queue head is the count's difference to its stamp. Every entry is younger
  // than the head in front of it, which leaves within a few cycles of its
  // expiry, so the difference never wraps through its 64 ticks (four
  // timeouts) while the queue drains.
  localparam int unsigned STAMP_W = 6;
  typedef logic [STAMP_W-1:0] stamp_t;

  function automatic age_t elapsed_age(stamp_t elapsed);
    return (elapsed >= stamp_t'(AGE_EXPIRED)) ? AGE_EXPIRED : age_t'(elapsed);
  endfunction

  function automatic age_t stamp_age(stamp_t now, stamp_t stamp);
    return elapsed_age(now - stamp);
  endfunction

  // Far-atomic fence: the write tracker of a marked writeback, and whether
  // that write failed, timed out or expired unsent
  typedef struct packed {
    logic                 valid;
    logic                 failed;
    logic [TRACKER_W-1:0] tracker;
  } fence_t;

  // Line slots of the requests standing aside, per slice and link
  localparam int unsigned ASIDE_SLOTS = 4;
  localparam int unsigned ASIDE_SLOT_W = 2;
  localparam int unsigned ASIDE_DEPTH = 32;

  // Smallest timeout the link honours, in cycles
  localparam int unsigned TIMEOUT_MIN = 64;

  // Link reset handshake. The socket answers an LRST within the bound, and
  // the first LRST after reset waits as long, so that an acknowledgement of
  // an LRST from before the reset arrives while it is still dropped.
  localparam int unsigned LRST_ANSWER_BOUND = 512;
  localparam int unsigned QUIET_W = $clog2(LRST_ANSWER_BOUND + 1);

  typedef enum logic [1:0] {
    LINK_INIT     = 2'd0,
    LINK_SEND_RST = 2'd1,
    LINK_WAIT_ACK = 2'd2,
    LINK_RUN      = 2'd3
  } link_state_e;

  // Tracker table rows
  typedef struct packed {
    logic [SLICE_ID_W-1:0] slice;
    mshr_id_t              mshr;
    ctx_t                  ctx;
    line_addr_t            line_addr;
  } read_entry_t;

  typedef struct packed {
    logic                  atomic;
    acct_t                 acct;
    logic [SLICE_ID_W-1:0] slice;
    mshr_id_t              mshr;
    ctx_t                  ctx;
    line_addr_t            line_addr;
  } write_entry_t;

  // Requester of an answer, from a tracker table or an unsent request
  typedef struct packed {
    lreq_kind_e            kind;
    acct_t                 acct;
    logic [SLICE_ID_W-1:0] slice;
    mshr_id_t              mshr;
    ctx_t                  ctx;
    line_addr_t            line_addr;
  } requester_info_t;

  localparam int unsigned DROP_COUNT_W = 16;

  /* verilator lint_on UNUSEDPARAM */

endpackage
