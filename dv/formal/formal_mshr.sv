// bth_slice_mshr with its fill engine, under a compare and a commit stage
// that follow the tag lookup's rules, against a model of two tracked MSHRs
module formal_mshr
  import bth_pkg::*;
  import bth_slice_pkg::*;
#(
    parameter  int ENTRIES       = MSHRS,
    parameter  bit TABLE_RULES   = 1'b1,
    parameter  bit FRAME_RULE    = 1'b1,
    localparam int RELEASE_BOUND = 12,
    localparam int AGE_W = 4
) (
    input logic            clk,
    input logic            rst_n,
    input gen_t            gen,
    input set_t            lookup_set_s2,
    input logic            take_release_enable,
    input logic            alloc_valid,
    input set_t            alloc_set,
    input way_t            alloc_way,
    input logic            alloc_sys,
    input logic            alloc_framed,
    input mshr_id_t        count_index_s3,
    input set_t            commit_set_s3,
    input way_t            commit_way_s3,
    input logic            commit_alloc_s3,
    input logic            commit_alloc_waiter_s3,
    input logic            commit_alloc_device_s3,
    input logic            commit_append_s3,
    input mshr_id_t        commit_index_s3,
    input logic            payload_write_enable,
    input mshr_id_t        payload_write_index,
    input mshr_row_t       payload_write_data,
    input mshr_row_t       payload_write_mask,
    input mshr_id_t        probe_index,
    input logic            fill_valid,
    input link_slice_rsp_t fill,
    input logic [WAITER_COUNT_W-1:0] append_slot,
    input waiter_t         append_waiter,
    input logic            gather_valid,
    input byte_mask_t      gather_mask,
    input logic            bank_grant,
    input line_data_t      bank_read_data,
    input logic            tag_grant,
    input logic            rsp_room,
    input logic            prompt
);

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_ALLOCATED,
    ENTRY_FETCHING,
    ENTRY_FILLING
  } entry_state_e;

  logic started_q = 1'b0;
  logic checks_on;

  // Unit outputs
  logic      [          WAYS-1:0] lookup_pinned_s2;
  logic      [          WAYS-1:0] lookup_pending_s2;
  mshr_id_t  [          WAYS-1:0] lookup_index_s2;
  logic                           free_found;
  logic                           take_found;
  mshr_id_t                       take_index;
  logic      [WAITER_COUNT_W-1:0] count_s3;
  logic                           commit_live_s3;
  mshr_id_t                       fill_index;
  set_t                           fill_set;
  way_t                           fill_way;
  logic                           fill_sys;
  logic                           fill_framed;
  logic      [WAITER_COUNT_W-1:0] fill_count;
  logic                           payload_read_enable;
  mshr_id_t                       payload_read_index;
  mshr_row_t                      payload_read_data;
  logic                           filled_valid;
  mshr_id_t                       filled_index;
  logic                           release_valid;
  mshr_id_t                       release_index;
  gen_t                           release_gen;
  logic                           release_failed;
  logic                           probe_valid;
  set_t                           probe_set;
  way_t                           probe_way;
  logic                           busy_s3;
  logic                           failed_s3;
  logic                           stat_live;
  gen_t                           stat_oldest_gen;
  logic                           fill_ready;
  logic                           bank_want;
  logic                           tag_request;
  tag_write_t                     fill_tag_write;
  logic                           rsp_valid;
  logic                           fill_accept;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);
  assign checks_on = started_q && rst_n;

  bth_slice_mshr #(
      .ENTRIES(ENTRIES)
  ) u_mshr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .gen                   (gen),
      .lookup_set_s2         (lookup_set_s2),
      .lookup_pinned_s2      (lookup_pinned_s2),
      .lookup_pending_s2     (lookup_pending_s2),
      .lookup_index_s2       (lookup_index_s2),
      .free_found            (free_found),
      .take_release_enable   (take_release_enable),
      .take_found            (take_found),
      .take_index            (take_index),
      .alloc_valid           (alloc_valid),
      .alloc_index           (take_index),
      .alloc_set             (alloc_set),
      .alloc_way             (alloc_way),
      .alloc_sys             (alloc_sys),
      .alloc_framed          (alloc_framed),
      .count_index_s3        (count_index_s3),
      .count_s3              (count_s3),
      .commit_set_s3         (commit_set_s3),
      .commit_way_s3         (commit_way_s3),
      .commit_live_s3        (commit_live_s3),
      .commit_alloc_s3       (commit_alloc_s3),
      .commit_alloc_waiter_s3(commit_alloc_waiter_s3),
      .commit_alloc_device_s3(commit_alloc_device_s3),
      .commit_append_s3      (commit_append_s3),
      .commit_index_s3       (commit_index_s3),
      .payload_write_enable  (payload_write_enable),
      .payload_write_index   (payload_write_index),
      .payload_write_data    (payload_write_data),
      .payload_write_mask    (payload_write_mask),
      .fill_index            (fill_index),
      .fill_set              (fill_set),
      .fill_way              (fill_way),
      .fill_sys              (fill_sys),
      .fill_framed           (fill_framed),
      .fill_count            (fill_count),
      .payload_read_enable   (payload_read_enable),
      .payload_read_index    (payload_read_index),
      .payload_read_data     (payload_read_data),
      .filled_valid          (filled_valid),
      .filled_index          (filled_index),
      .release_valid         (release_valid),
      .release_index         (release_index),
      .release_gen           (release_gen),
      .release_failed        (release_failed),
      .probe_index           (probe_index),
      .probe_valid           (probe_valid),
      .probe_set             (probe_set),
      .probe_way             (probe_way),
      .busy_s3               (busy_s3),
      .failed_s3             (failed_s3),
      .stat_live             (stat_live),
      .stat_oldest_gen       (stat_oldest_gen)
  );

  bth_slice_mshr_fill u_fill (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (1'b1),
      .xbar_slice_fill_valid (fill_valid),
      .xbar_slice_fill       (fill),
      .slice_xbar_fill_ready (fill_ready),
      .fill_index            (fill_index),
      .fill_set              (fill_set),
      .fill_way              (fill_way),
      .fill_sys              (fill_sys),
      .fill_framed           (fill_framed),
      .fill_count            (fill_count),
      .payload_read_enable   (payload_read_enable),
      .payload_read_index    (payload_read_index),
      .payload_read_data     (payload_read_data),
      .snoop_append_valid    (commit_append_s3),
      .snoop_append_index    (commit_index_s3),
      .snoop_append_slot     (append_slot),
      .snoop_append_waiter   (append_waiter),
      .snoop_gather_valid    (gather_valid),
      .snoop_gather_index    (commit_index_s3),
      .snoop_gather_mask     (gather_mask),
      .filled_valid          (filled_valid),
      .filled_index          (filled_index),
      .release_valid         (release_valid),
      .release_index         (release_index),
      .release_gen           (release_gen),
      .release_failed        (release_failed),
      .fill_bank_want        (bank_want),
      .fill_bank             (),
      .fill_bank_row         (),
      .fill_bank_access      (),
      .fill_bank_write       (),
      .fill_bank_write_data  (),
      .fill_bank_grant       (bank_grant),
      .result_bank_reserve   (),
      .result_bank           (),
      .result_bank_row       (),
      .result_bank_read      (),
      .result_bank_write     (),
      .result_bank_write_data(),
      .result_bank_read_data (bank_read_data),
      .fill_tag_request      (tag_request),
      .fill_tag_write        (fill_tag_write),
      .fill_tag_grant        (tag_grant),
      .fill_rsp_valid        (rsp_valid),
      .fill_rsp              (),
      .fill_rsp_room         (rsp_room)
  );

  assign fill_accept = fill_valid && fill_ready;

  // ---------------------------------------------------------------------------
  // Two tracked MSHRs
  // ---------------------------------------------------------------------------
  // A flop without reset or enable stands in for an anyconst
  mshr_id_t     tracked           [2];
  entry_state_e state_q           [2];
  logic         committed_q       [2];
  logic         prompt_q          [2];
  logic [AGE_W-1:0] age_q         [2];
  logic         alloc_here        [2];
  logic         release_here      [2];

  always_ff @(posedge clk) begin
    tracked[0] <= tracked[0];
    tracked[1] <= tracked[1];
  end

  // A reduced table sees only its own indices
  always_comb begin
    if (ENTRIES < MSHRS) begin
      assume (tracked[0] < mshr_id_t'(ENTRIES) && tracked[1] < mshr_id_t'(ENTRIES));
      assume (fill.mshr < mshr_id_t'(ENTRIES));
      assume (count_index_s3 < mshr_id_t'(ENTRIES) && commit_index_s3 < mshr_id_t'(ENTRIES));
      assume (payload_write_index < mshr_id_t'(ENTRIES) && probe_index < mshr_id_t'(ENTRIES));
    end
  end

  for (genvar j = 0; j < 2; j++) begin : g_track
    assign alloc_here[j] = alloc_valid && take_found && take_index == tracked[j];
    assign release_here[j] = release_valid && release_index == tracked[j];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[j] <= ENTRY_FREE;
        committed_q[j] <= 1'b0;
        age_q[j] <= '0;
        prompt_q[j] <= 1'b0;
      end else begin
        if (alloc_here[j]) begin
          state_q[j] <= ENTRY_ALLOCATED;
          committed_q[j] <= 1'b0;
        end else if (release_here[j]) begin
          state_q[j] <= ENTRY_FREE;
        end else if (state_q[j] == ENTRY_ALLOCATED && commit_alloc_s3
                     && commit_index_s3 == tracked[j]) begin
          state_q[j] <= ENTRY_FETCHING;
          committed_q[j] <= 1'b1;
        end else if (state_q[j] == ENTRY_FETCHING && fill_accept && fill.mshr == tracked[j]) begin
          state_q[j] <= ENTRY_FILLING;
        end
        if (fill_accept && fill.mshr == tracked[j]) begin
          age_q[j] <= '0;
          prompt_q[j] <= 1'b1;
        end else if (state_q[j] == ENTRY_FILLING && age_q[j] != '1) begin
          age_q[j] <= age_q[j] + AGE_W'(1);
        end
        if (!prompt) begin
          prompt_q[j] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbours
  // ---------------------------------------------------------------------------
  // The compare stage allocates the MSHR offered to it, and a framed one
  // only on an unpinned way of the set it looks up. The commit stage
  // commits each allocation once, appends only to a live MSHR of its frame
  // with room on its list, and reads the count of the MSHR it commits. The
  // link answers each fetch once. With prompt set, the bank, tag port and
  // response port grant at once.
  always_comb begin
    if (checks_on) begin
      if (alloc_valid) begin
        assume (take_found);
        if (alloc_framed) begin
          assume (alloc_set == lookup_set_s2 && !lookup_pinned_s2[alloc_way]);
        end
      end
      assume (!(alloc_valid && commit_alloc_s3 && take_index == commit_index_s3));
      if (commit_alloc_s3 || commit_append_s3 || gather_valid) begin
        assume (count_index_s3 == commit_index_s3);
      end
      if (commit_append_s3) begin
        assume (commit_live_s3 && count_s3 < WAITER_COUNT_W'(WAITERS));
        assume (append_slot == count_s3);
      end
      if (gather_valid) begin
        assume (commit_live_s3);
      end
      for (int j = 0; j < 2; j++) begin
        if (commit_alloc_s3 && commit_index_s3 == tracked[j]) begin
          assume (state_q[j] == ENTRY_ALLOCATED);
        end
        if (fill_valid && fill.mshr == tracked[j]) begin
          assume (state_q[j] == ENTRY_FETCHING);
        end
        if (payload_write_enable && payload_write_index == tracked[j]) begin
          assume (state_q[j] != ENTRY_FREE);
        end
      end
      if (prompt) begin
        assume (bank_grant == bank_want && tag_grant && rsp_room);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The fill engine's issue step holds exactly the tracked MSHR in its
  // filling state, and its result step is busy only with a fill in the
  // issue step
  always_comb begin
    if (checks_on && TABLE_RULES) begin
      for (int j = 0; j < 2; j++) begin
        assert ((state_q[j] == ENTRY_FILLING)
                == (u_fill.issue_valid_q && u_fill.issue_mshr_q == tracked[j]));
        if (state_q[j] == ENTRY_FILLING && prompt_q[j]) begin
          assert (age_q[j] <= AGE_W'(RELEASE_BOUND));
        end
      end
      assert (!u_fill.result_valid_q || u_fill.issue_valid_q);

      // A fill's tag write touches neither the tag nor the valid bit
      assert (fill_tag_write.field_mask.tag == '0 && !fill_tag_write.field_mask.valid
              && fill_tag_write.clear_valid == '0);
    end
  end

  always_comb begin
    if (checks_on && TABLE_RULES) begin
      for (int j = 0; j < 2; j++) begin
        // The table's live flag follows the model
        assert (u_mshr.valid_q[tracked[j]] == (state_q[j] != ENTRY_FREE));

        // No MSHR is allocated while live, unless released in that cycle
        if (alloc_here[j]) begin
          assert (state_q[j] == ENTRY_FREE || release_here[j]);
        end

        // An MSHR is released once, after its fill, and filled only while
        // its fill is in the engine
        if (release_here[j]) begin
          assert (state_q[j] == ENTRY_FILLING);
        end
        if (filled_valid && filled_index == tracked[j]) begin
          assert (state_q[j] == ENTRY_FILLING);
        end

        // With prompt grants from its fill on, a filled MSHR is released
        // within the bound
        if (state_q[j] == ENTRY_FILLING && prompt_q[j] && prompt) begin
          assert (age_q[j] < AGE_W'(RELEASE_BOUND) || release_here[j]);
        end

        // The commit stage sees an MSHR live only while it holds the frame
        if (commit_live_s3 && count_index_s3 == tracked[j]) begin
          assert (state_q[j] != ENTRY_FREE && u_mshr.framed_q[tracked[j]]
                  && u_mshr.set_q[tracked[j]] == commit_set_s3
                  && u_mshr.way_q[tracked[j]] == commit_way_s3);
        end
      end
    end
  end

  // Two live framed MSHRs never hold one frame. Live is read from the table
  // here, which the model's live flag equals (above). Bit-level pdr stalls on
  // this word compare, so the small table proves it by induction on its own.
  always_comb begin
    if (checks_on && FRAME_RULE) begin
      if (tracked[0] != tracked[1] && u_mshr.valid_q[tracked[0]] && u_mshr.valid_q[tracked[1]]
          && u_mshr.framed_q[tracked[0]] && u_mshr.framed_q[tracked[1]]) begin
        assert (u_mshr.set_q[tracked[0]] != u_mshr.set_q[tracked[1]]
                || u_mshr.way_q[tracked[0]] != u_mshr.way_q[tracked[1]]);
      end
    end
  end

  logic unused;
  assign unused = ^{lookup_pending_s2, lookup_index_s2, free_found, release_gen, release_failed,
                    probe_valid, probe_set, probe_way, busy_s3, failed_s3, stat_live,
                    stat_oldest_gen, tag_request, rsp_valid, committed_q[0], committed_q[1],
                    age_q[0], age_q[1]};

endmodule
