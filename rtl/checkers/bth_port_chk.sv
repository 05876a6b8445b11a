// Port adapter rules seen at its AXI slave and toward the crossbar: every
// channel holds valid and payload until ready, no transfer is taken before
// init_done, R beats of each ARID come burst by burst in AR order with RLAST
// on the last beat, B of each AWID comes in AW order after the last W beat,
// and an atomic gets one R beat with its AWID.
module bth_port_chk
  import bth_pkg::*;
#(
    parameter int unsigned PORT_ID = 0
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              init_done,
    // AXI
    input logic            [   AXI_ID_W-1:0] awid,
    input logic            [     ADDR_W-1:0] awaddr,
    input logic            [  AXI_LEN_W-1:0] awlen,
    input logic            [ AXI_SIZE_W-1:0] awsize,
    input logic            [AXI_BURST_W-1:0] awburst,
    input axi_user_t                         awuser,
    input logic                              awvalid,
    input logic                              awready,
    input logic            [ AXI_DATA_W-1:0] wdata,
    input logic            [ AXI_STRB_W-1:0] wstrb,
    input logic                              wlast,
    input logic                              wvalid,
    input logic                              wready,
    input logic            [   AXI_ID_W-1:0] bid,
    input logic            [ AXI_RESP_W-1:0] bresp,
    input logic                              bvalid,
    input logic                              bready,
    input logic            [   AXI_ID_W-1:0] arid,
    input logic            [     ADDR_W-1:0] araddr,
    input logic            [  AXI_LEN_W-1:0] arlen,
    input logic            [ AXI_SIZE_W-1:0] arsize,
    input logic            [AXI_BURST_W-1:0] arburst,
    input axi_user_t                         aruser,
    input logic                              arvalid,
    input logic                              arready,
    input logic            [   AXI_ID_W-1:0] rid,
    input logic            [ AXI_DATA_W-1:0] rdata,
    input logic            [ AXI_RESP_W-1:0] rresp,
    input logic                              rlast,
    input logic                              rvalid,
    input logic                              rready,
    // Crossbar
    input logic                              req_valid,
    input port_slice_req_t                   req,
    input logic            [ SLICE_ID_W-1:0] req_slice,
    input logic                              req_ready,
    input logic                              rsp_valid,
    input slice_port_rsp_t                   rsp,
    input logic                              rsp_ready
);

  localparam int unsigned IDS = 1 << AXI_ID_W;

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;
  assign checks_off = !rst_n;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  bth_handshake_chk #(
      .WIDTH(AXI_ID_W + ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W + AXI_USER_W)
  ) u_aw_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (awvalid),
      .ready  (awready),
      .payload({awid, awaddr, awlen, awsize, awburst, awuser})
  );

  bth_handshake_chk #(
      .WIDTH(AXI_DATA_W + AXI_STRB_W + 1)
  ) u_w_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (wvalid),
      .ready  (wready),
      .payload({wdata, wstrb, wlast})
  );

  bth_handshake_chk #(
      .WIDTH(AXI_ID_W + AXI_RESP_W)
  ) u_b_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (bvalid),
      .ready  (bready),
      .payload({bid, bresp})
  );

  bth_handshake_chk #(
      .WIDTH(AXI_ID_W + ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W + AXI_USER_W)
  ) u_ar_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (arvalid),
      .ready  (arready),
      .payload({arid, araddr, arlen, arsize, arburst, aruser})
  );

  bth_handshake_chk #(
      .WIDTH(AXI_ID_W + AXI_DATA_W + AXI_RESP_W + 1)
  ) u_r_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rvalid),
      .ready  (rready),
      .payload({rid, rdata, rresp, rlast})
  );

  bth_handshake_chk #(
      .WIDTH($bits(port_slice_req_t) + SLICE_ID_W)
  ) u_req_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (req_valid),
      .ready  (req_ready),
      .payload({req, req_slice})
  );

  bth_handshake_chk #(
      .WIDTH($bits(slice_port_rsp_t))
  ) u_rsp_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rsp_valid),
      .ready  (rsp_ready),
      .payload(rsp)
  );

  // ---------------------------------------------------------------------------
  // Start-up and fixed fields
  // ---------------------------------------------------------------------------
  a_no_ready_before_init :
  assert property (@(posedge clk) disable iff (checks_off)
      !init_done |-> !awready && !wready && !arready)
  else $error("port %0d takes a transfer before init_done", PORT_ID);

  a_no_exokay :
  assert property (@(posedge clk) disable iff (checks_off)
      (!rvalid || rresp != AXI_RESP_EXOKAY) && (!bvalid || bresp != AXI_RESP_EXOKAY))
  else $error("port %0d answers EXOKAY", PORT_ID);

  a_request_port :
  assert property (@(posedge clk) disable iff (checks_off)
      req_valid |-> req.requester.port == PORT_W'(PORT_ID))
  else $error("port %0d sends a request for another port", PORT_ID);

  a_request_slice :
  assert property (@(posedge clk) disable iff (checks_off) req_valid |-> req_slice == line_slice(
      req.line_addr
  ))
  else $error("port %0d routes a line to the wrong slice", PORT_ID);

  a_response_port :
  assert property (@(posedge clk) disable iff (checks_off)
      rsp_valid |-> rsp.requester.port == PORT_W'(PORT_ID))
  else $error("port %0d gets another port's response", PORT_ID);

  // ---------------------------------------------------------------------------
  // Response order per ID
  // ---------------------------------------------------------------------------
  // Lengths of the outstanding read bursts per ARID in AR order, and the
  // beats left of the burst on R
  int unsigned read_bursts_q   [IDS] [$];
  int unsigned read_left_q     [IDS];
  // Atomics waiting for their R beat, per AWID
  int unsigned atomic_count_q  [IDS];
  // Serial numbers of the AWs of each AWID, the W beats owed in AW order, and
  // the count of AWs whose W beats are all in
  int unsigned write_serial_q  [IDS] [$];
  int unsigned w_bursts_q      [  $];
  int unsigned w_left_q;
  int unsigned aw_serial_q;
  int unsigned w_done_serial_q;

  function automatic logic is_atomic(atom_op_e atom_op);
    return atom_op != ATOM_NONE && atom_op <= ATOM_CAS;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        read_bursts_q[id].delete();
        write_serial_q[id].delete();
        read_left_q[id]    <= 0;
        atomic_count_q[id] <= 0;
      end
      w_bursts_q.delete();
      w_left_q        <= 0;
      aw_serial_q     <= 0;
      w_done_serial_q <= 0;
    end else begin
      // R
      if (rvalid && rready) begin
        automatic int unsigned left = read_left_q[rid];
        if (left == 0 && read_bursts_q[rid].size() != 0) begin
          left = read_bursts_q[rid].pop_front();
        end
        if (left != 0) begin
          a_rlast_at_burst_end :
          assert (rlast == (left == 1))
          else $error("port %0d ID %0h RLAST %0d with %0d beats left", PORT_ID, rid, rlast, left);
          read_left_q[rid] <= left - 1;
        end else begin
          a_r_outstanding :
          assert (atomic_count_q[rid] != 0 && rlast)
          else
            $error("port %0d R beat for ID %0h with no read or atomic outstanding", PORT_ID, rid);
          if (atomic_count_q[rid] != 0) begin
            atomic_count_q[rid] <= atomic_count_q[rid] - 1;
          end
        end
      end

      // B
      if (bvalid && bready) begin
        a_b_outstanding :
        assert (write_serial_q[bid].size() != 0 && write_serial_q[bid][0] < w_done_serial_q)
        else $error("port %0d B for ID %0h before its AW and last W beat", PORT_ID, bid);
        if (write_serial_q[bid].size() != 0) begin
          void'(write_serial_q[bid].pop_front());
        end
      end

      // W beats count against the AWs in order
      if (wvalid && wready) begin
        automatic int unsigned left = w_left_q;
        if (left == 0 && w_bursts_q.size() != 0) begin
          left = w_bursts_q.pop_front();
        end
        a_w_after_aw :
        assert (left != 0)
        else $error("port %0d took a W beat with no AW", PORT_ID);
        if (left != 0) begin
          a_wlast :
          assert (wlast == (left == 1))
          else $error("port %0d WLAST %0d does not match AWLEN", PORT_ID, wlast);
          w_left_q <= left - 1;
          if (left == 1) begin
            w_done_serial_q <= w_done_serial_q + 1;
          end
        end
      end

      // Requests. An ID must not be shared by an outstanding atomic and an
      // outstanding read, as AXI5 asks, or the R beats could not be told apart.
      if (arvalid && arready) begin
        a_ar_id_free_of_atomics :
        assert (atomic_count_q[arid] == 0)
        else $error("port %0d AR ID %0h reuses the ID of an outstanding atomic", PORT_ID, arid);
        read_bursts_q[arid].push_back(int'(arlen) + 1);
      end
      if (awvalid && awready) begin
        write_serial_q[awid].push_back(aw_serial_q);
        w_bursts_q.push_back(int'(awlen) + 1);
        aw_serial_q <= aw_serial_q + 1;
        if (is_atomic(awuser.atom_op)) begin
          a_atomic_id_free_of_reads :
          assert (read_left_q[awid] == 0 && read_bursts_q[awid].size() == 0)
          else $error("port %0d atomic ID %0h reuses the ID of an outstanding read", PORT_ID, awid);
          atomic_count_q[awid] <= atomic_count_q[awid] + 1;
        end
      end
    end
  end


  // Cover points, bursts, atomics and responses
  c_wrap_read :
  cover property (@(posedge clk) disable iff (checks_off)
      arvalid && arready && arburst == AXI_BURST_WRAP);
  c_fixed_read :
  cover property (@(posedge clk) disable iff (checks_off)
      arvalid && arready && arburst == AXI_BURST_FIXED);
  c_longest_read :
  cover property (@(posedge clk) disable iff (checks_off) arvalid && arready && arlen == '1);
  c_atomic_write :
  cover property (@(posedge clk) disable iff (checks_off)
      awvalid && awready && awuser.atom_op != ATOM_NONE);
  c_read_slverr :
  cover property (@(posedge clk) disable iff (checks_off)
      rvalid && rready && rresp == AXI_RESP_SLVERR);
  c_read_decerr :
  cover property (@(posedge clk) disable iff (checks_off)
      rvalid && rready && rresp == AXI_RESP_DECERR);
  c_write_slverr :
  cover property (@(posedge clk) disable iff (checks_off)
      bvalid && bready && bresp == AXI_RESP_SLVERR);
  c_request_stalled :
  cover property (@(posedge clk) disable iff (checks_off) req_valid && !req_ready);
  c_r_stalled :
  cover property (@(posedge clk) disable iff (checks_off) rvalid && !rready);

endmodule
