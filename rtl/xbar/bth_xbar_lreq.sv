// Slice-to-link crossbar. Each slice request is routed by the address map to
// its home link and queued in the in-order queue of its slice and link pair,
// so that every request for one line follows one path. Each queue head is
// offered to its link on its own. A slice sends a request only while the
// room bits of its home link, which come from flops here, show its queue and
// the link's intake of each of its answer classes open, and every request
// sent is taken.
module bth_xbar_lreq
  import bth_pkg::*;
  import bth_link_pkg::stamp_t;
#(
    parameter int NUM_SLICES  = BUILD_SLICES,
    parameter int NUM_LINKS   = BUILD_LINKS,
    parameter int QUEUE_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // Slices
    input  logic            slice_xbar_lreq_valid[NUM_SLICES],
    input  slice_link_req_t slice_xbar_lreq      [NUM_SLICES],
    output lreq_room_t      xbar_slice_lreq_room [NUM_SLICES],

    // Links, one queue head per slice. Each entry keeps the link's tick
    // count from its push, so that the link ages it from there.
    output logic            xbar_link_lreq_valid[NUM_LINKS][NUM_SLICES],
    output slice_link_req_t xbar_link_lreq      [NUM_LINKS][NUM_SLICES],
    output stamp_t          xbar_link_lreq_stamp[NUM_LINKS][NUM_SLICES],
    input  logic            link_xbar_lreq_ready[NUM_LINKS][NUM_SLICES],
    input  stamp_t          link_xbar_lreq_stamp[NUM_LINKS]
);

  localparam int REQ_W = $bits(slice_link_req_t);
  localparam int ENTRY_W = $bits(stamp_t) + REQ_W;
  localparam int INTAKE_W = 9;
  localparam int CLASSES = 2;
  localparam int CLASS_FILL = 0;
  localparam int CLASS_ACK = 1;

  // Intake limit. A link answers expired requests at one fill and one write
  // answer per cycle, so the requests of each class that enter its queues may
  // run ahead of one per cycle by only what the timeout bound leaves spare,
  // less the answer pipeline (T/8 - 4, which never binds at the default
  // timeout). A far atomic counts in both classes, because it times out on a
  // write tracker, whose timeouts share one answer per cycle with the writes,
  // and is answered with a fill.
  logic [ TIMEOUT_W-4:0] timeout_eighth;
  logic [  INTAKE_W-1:0] intake_cap;
  logic [NUM_SLICES-1:0] push_fill_class;
  logic [NUM_SLICES-1:0] push_ack_class;
  logic [  INTAKE_W-1:0] intake_count_q  [NUM_LINKS] [CLASSES];
  logic                  intake_open_q   [NUM_LINKS] [CLASSES];
  logic [NUM_SLICES-1:0] queue_push_fire [NUM_LINKS];
  logic [NUM_SLICES-1:0] lreq_accept;

  if (NUM_LINKS > BUILD_LINKS) begin : g_links_check
    $error("bth_xbar_lreq: NUM_LINKS exceeds the room bits of lreq_room_t");
  end

  assign timeout_eighth = cfg.timeout[TIMEOUT_W-1:3];
  assign intake_cap = timeout_eighth < (TIMEOUT_W - 3)'(8) ? INTAKE_W'(4)
      : timeout_eighth > (TIMEOUT_W - 3)'({INTAKE_W{1'b1}}) ? '1 : timeout_eighth[INTAKE_W-1:0] - INTAKE_W'(4);

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_class
    assign push_fill_class[slice] = slice_xbar_lreq[slice].kind != LREQ_WRITE;
    assign push_ack_class[slice]  = slice_xbar_lreq[slice].kind != LREQ_READ;
  end

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_intake
    for (genvar class_index = 0; class_index < CLASSES; class_index++) begin : g_class
      logic [  INTAKE_W-1:0] count_after[NUM_SLICES+1];
      logic [NUM_SLICES-1:0] class_push;
      logic [  NUM_SLICES:0] open_after;

      assign class_push = queue_push_fire[link]
          & (class_index == CLASS_FILL ? push_fill_class : push_ack_class);

      // The count after each possible number of pushes, and whether the
      // intake is open then, are formed from flops, because the pushes come
      // late from the slices and only select them
      for (genvar pushes = 0; pushes <= NUM_SLICES; pushes++) begin : g_after
        logic [INTAKE_W-1:0] count_next;

        assign count_next = intake_count_q[link][class_index] + INTAKE_W'(1) - INTAKE_W'(pushes);
        assign count_after[pushes] = count_next > intake_cap ? intake_cap : count_next;
        assign open_after[pushes] = count_after[pushes] >= INTAKE_W'(NUM_SLICES);
      end

      // The intake is open while every slice may push in the same cycle
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          intake_count_q[link][class_index] <= INTAKE_W'(NUM_SLICES);
          intake_open_q[link][class_index]  <= 1'b1;
        end else begin
          intake_count_q[link][class_index] <= count_after[$countones(class_push)];
          intake_open_q[link][class_index]  <= open_after[$countones(class_push)];
        end
      end
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    logic [LINK_ID_W-1:0] home_link;
    logic [NUM_LINKS-1:0] queue_push_ready;
    logic [NUM_LINKS-1:0] queue_open;

    // Address map
    assign home_link = cfg_home_link(cfg, slice_xbar_lreq[slice].line_addr);

    for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
      logic               push_valid;
      logic [ENTRY_W-1:0] head_data;

      assign queue_open[link] = (!push_fill_class[slice] || intake_open_q[link][CLASS_FILL])
          && (!push_ack_class[slice] || intake_open_q[link][CLASS_ACK]);
      assign push_valid = slice_xbar_lreq_valid[slice] && home_link == LINK_ID_W'(link);
      assign queue_push_fire[link][slice] = push_valid && queue_push_ready[link];

      bth_ram_queue #(
          .WIDTH(ENTRY_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(push_valid),
          .push_ready(queue_push_ready[link]),
          .push_data ({link_xbar_lreq_stamp[link], slice_xbar_lreq[slice]}),
          .pop_valid (xbar_link_lreq_valid[link][slice]),
          .pop_ready (link_xbar_lreq_ready[link][slice]),
          .pop_data  (head_data)
      );

      assign xbar_link_lreq[link][slice] = slice_link_req_t'(head_data[REQ_W-1:0]);
      assign xbar_link_lreq_stamp[link][slice] = head_data[ENTRY_W-1:REQ_W];
    end

    // Room bits. The queue's ready is the top bit of its count and its
    // active flag, so no request reaches them.
    always_comb begin
      xbar_slice_lreq_room[slice] = '0;
      for (int link = 0; link < NUM_LINKS; link++) begin
        xbar_slice_lreq_room[slice].queue_room[link] = queue_push_ready[link];
        xbar_slice_lreq_room[slice].fill_open[link]  = intake_open_q[link][CLASS_FILL];
        xbar_slice_lreq_room[slice].ack_open[link]   = intake_open_q[link][CLASS_ACK];
      end
    end

    // Whether the routed queue takes the request, for the checker
    if (NUM_LINKS > 1) begin : g_route_accept
      assign lreq_accept[slice] = queue_push_ready[home_link] && queue_open[home_link];
    end else begin : g_one_link
      logic unused_home_link;

      assign unused_home_link = ^home_link;
      assign lreq_accept[slice] = queue_push_ready[0] && queue_open[0];
    end
  end

endmodule
