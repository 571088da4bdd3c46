// =============================================================================
// pcn_dc_store.sv : kept DC estimates and a burst's pick
// =============================================================================

module pcn_dc_store
  import pcn_pkg::*;
#(
    parameter int Depth = 8
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [TimeWidth-1:0] sample_count_i,

    // front end
    input  pcn_iq_vec_t                   dc_i,
    input  logic                          step_new_i,
    input  logic        [  TimeWidth-1:0] step_index_i,
    input  logic signed [GainDbWidth-1:0] step_db_i,
    output logic                          dc_restart_o,
    output logic                          after_burst_o,
    output logic                          after_reject_o,

    // sequencer
    input logic                 preroll_i,
    input logic                 latch_i,
    input logic                 searching_i,
    input logic [TimeWidth-1:0] limit_peak_i,
    input logic                 accept_i,
    input logic [TimeWidth-1:0] air_end_i,
    input logic [TimeWidth-1:0] freeze_until_i,
    input logic                 reject_i,
    input logic [TimeWidth-1:0] reject_end_i,

    // pick of the latch cycle
    output pcn_iq_vec_t                   pick_dc_o,
    output logic                          pick_valid_o,
    output logic signed [GainDbWidth-1:0] pick_db_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int SnapPeriod = 704;
  localparam int SnapWidth = $clog2(SnapPeriod);
  localparam int SlotWidth = $clog2(Depth);
  localparam logic [TimeWidth-1:0] SettleLead = TimeWidth'(256 + 16);
  localparam int EarlyWidth = 7;
  localparam logic [EarlyWidth-1:0] EarlyFirst = EarlyWidth'(8);
  localparam logic [EarlyWidth-1:0] EarlyLast = EarlyWidth'(64);
  localparam logic [TimeWidth-1:0] BurstLead = TimeWidth'(SymSamples + 64 - 1);
  localparam logic [TimeWidth-1:0] TrackRun = TimeWidth'(256);
  localparam logic [TimeWidth-1:0] PrefixLead = TimeWidth'(SymSamples - 1);
  // The steps since an estimate sum to the gain change but for saturated
  // restores, so ten bits hold any sum between two kept estimates
  localparam int MarkWidth = GainDbWidth + 4;
  localparam logic signed [MarkWidth-1:0] MarkMax = MarkWidth'(31);
  localparam logic signed [MarkWidth-1:0] MarkMin = MarkWidth'(-32);

  typedef struct packed {
    logic                 valid;
    logic                 aged;
    logic                 short_mark;
    logic [TimeWidth-1:0] time_index;
    logic [MarkWidth-1:0] mark;
    pcn_iq_vec_t          dc;
  } slot_t;

  function automatic logic reached(logic [TimeWidth-1:0] now, logic [TimeWidth-1:0] mark);
    logic [TimeWidth-1:0] difference;
    difference = now - mark;
    return !difference[TimeWidth-1];
  endfunction

  // Taken no later than a limit, or aged
  function automatic logic taken_by(logic aged, logic [TimeWidth-1:0] time_index,
                                    logic [TimeWidth-1:0] limit);
    return aged || reached(limit, time_index);
  endfunction

  // ===========================================================================
  // Restarts
  // ===========================================================================
  logic                  started_q;
  logic [ TimeWidth-1:0] restart_time_q;
  logic                  settle_armed_q;
  logic                  early_armed_q;
  logic [EarlyWidth-1:0] early_lead_q;
  logic                  first_preroll;
  logic                  restart;
  logic                  settle_due;
  logic [ TimeWidth-1:0] early_mark;
  logic                  early_due;
  logic                  any_kept;

  // air time of the latest accepted burst
  logic                  air_pending_q;
  logic [ TimeWidth-1:0] air_end_q;
  logic                  air_over;
  logic                  after_burst_q;

  // no-take period after rejected detections
  logic                  reject_q;
  logic [ TimeWidth-1:0] reject_end_q;
  logic                  hold_pending_q;
  logic [ TimeWidth-1:0] hold_end_q;
  logic                  hold_over;
  logic                  after_reject_q;
  logic [ TimeWidth-1:0] reject_track_end_q;

  assign first_preroll = preroll_i && !started_q;
  assign restart       = first_preroll || step_new_i || air_over || hold_over;
  assign settle_due    = settle_armed_q && reached(sample_count_i, restart_time_q + SettleLead);
  assign early_mark    = restart_time_q + TimeWidth'(early_lead_q);
  assign early_due     = early_armed_q && reached(sample_count_i, early_mark);

  // A step restarts from the change of the gain word, because the front end
  // restarts its estimators until the new gain reaches the antenna, but the
  // settling windows count from its first sample at the new gain. The short
  // marks are armed only when the ring is empty at the restart.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q      <= 1'b0;
      restart_time_q <= '0;
      settle_armed_q <= 1'b0;
      early_armed_q  <= 1'b0;
      early_lead_q   <= EarlyFirst;
    end else begin
      if (first_preroll) begin
        started_q      <= 1'b1;
        restart_time_q <= sample_count_i;
      end else if (step_new_i) begin
        restart_time_q <= step_index_i;
      end else if (air_over || hold_over) begin
        restart_time_q <= sample_count_i;
      end

      if (restart) begin
        settle_armed_q <= 1'b1;
        early_armed_q  <= !any_kept;
        early_lead_q   <= EarlyFirst;
      end else begin
        if (settle_due) settle_armed_q <= 1'b0;
        // The settling mark also ends the short marks, so that a count
        // compared modulo 2^32 cannot leave them armed behind it
        if (settle_due || (early_due && early_lead_q == EarlyLast)) early_armed_q <= 1'b0;
        if (early_due) early_lead_q <= early_lead_q << 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Air time of accepted bursts
  // ---------------------------------------------------------------------------
  // A following job's PREROLL may run the estimators over the samples of a
  // burst still on the air. The estimators therefore restart when the burst
  // has left the air and run for 256 samples, as after a gain step. The
  // window ends where the AGC freeze ends, 256 samples after the burst.
  assign air_over      = air_pending_q && reached(sample_count_i, air_end_q);
  assign dc_restart_o  = air_over || hold_over;
  assign after_burst_o = after_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      air_pending_q <= 1'b0;
      air_end_q     <= '0;
      after_burst_q <= 1'b0;
    end else begin
      if (accept_i) begin
        air_pending_q <= 1'b1;
        air_end_q     <= air_end_i;
      end else if (air_over) begin
        air_pending_q <= 1'b0;
        after_burst_q <= 1'b1;
      end else if (after_burst_q && reached(sample_count_i, freeze_until_i)) begin
        after_burst_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rejected detections
  // ---------------------------------------------------------------------------
  // The end of a rejection is registered first and compared with a running
  // period in the next cycle, where the later end holds. Both cycles block
  // the takes. A search can answer after the end of its detection's air
  // time, so the restart and its window count from the sample at which the
  // period is over, not from its end. The window has no AGC freeze.
  assign hold_over      = hold_pending_q && !reject_q && reached(sample_count_i, hold_end_q);
  assign after_reject_o = after_reject_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_q           <= 1'b0;
      reject_end_q       <= '0;
      hold_pending_q     <= 1'b0;
      hold_end_q         <= '0;
      after_reject_q     <= 1'b0;
      reject_track_end_q <= '0;
    end else begin
      reject_q <= reject_i;
      if (reject_i) begin
        reject_end_q <= reject_end_i;
      end

      if (reject_q) begin
        hold_pending_q <= 1'b1;
        if (!hold_pending_q || reached(reject_end_q, hold_end_q)) begin
          hold_end_q <= reject_end_q;
        end
      end else if (hold_over) begin
        hold_pending_q <= 1'b0;
      end

      if (hold_over) begin
        after_reject_q     <= 1'b1;
        reject_track_end_q <= sample_count_i + TrackRun;
      end else if (after_reject_q && reached(sample_count_i, reject_track_end_q)) begin
        after_reject_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Taking estimates
  // ===========================================================================
  logic [SnapWidth-1:0] snap_count_q;
  logic                 sample_seen_q;
  logic [TimeWidth-1:0] last_count_q;
  logic                 snap_due;
  logic                 take_blocked;
  logic                 take;
  logic                 taken_now;
  logic [MarkWidth-1:0] mark_q;
  logic [MarkWidth-1:0] mark_next;

  assign snap_due = sample_seen_q && (snap_count_q == SnapWidth'(SnapPeriod - 1));
  assign mark_next = mark_q + (step_new_i ? MarkWidth'(step_db_i) : '0);

  // Nothing is taken in a restart cycle, from the acceptance of a burst until
  // it has left the air, nor from a rejection to the end of its period,
  // because such an estimate can hold the burst's samples. The settling mark
  // can fall one cycle ahead of a snap of the same sample, and only one
  // estimate is kept per sample count.
  assign take_blocked = restart || accept_i || air_pending_q || reject_i || reject_q ||
                        hold_pending_q || taken_now;
  assign take = !take_blocked &&
                (settle_due || early_due || (snap_due && started_q && !settle_armed_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_count_q  <= '0;
      sample_seen_q <= 1'b0;
      last_count_q  <= '0;
      mark_q        <= '0;
    end else begin
      last_count_q  <= sample_count_i;
      sample_seen_q <= sample_count_i != last_count_q;
      if (sample_seen_q) begin
        snap_count_q <= snap_due ? '0 : snap_count_q + 1'b1;
      end
      mark_q <= mark_next;
    end
  end

  // ===========================================================================
  // Store
  // ===========================================================================
  // A ring of Depth slots with head_q on the newest. Slots are written in
  // sample order, so age follows the distance behind the head.
  slot_t                 slot_q        [Depth];
  logic  [SlotWidth-1:0] head_q;
  logic  [TimeWidth-1:0] burst_limit_q;
  logic  [TimeWidth-1:0] discard_limit;
  logic                  discard;
  logic  [    Depth-1:0] slot_valid;
  logic  [    Depth-1:0] slot_early;
  logic  [    Depth-1:0] slot_before;
  logic  [    Depth-1:0] slot_clean;
  logic  [    Depth-1:0] early_by_age;
  logic  [    Depth-1:0] before_by_age;
  logic  [    Depth-1:0] valid_by_age;
  logic  [    Depth-1:0] clean_by_age;
  logic  [TimeWidth-1:0] pick_limit;
  logic  [TimeWidth-1:0] prefix_limit;

  assign pick_limit    = limit_peak_i - BurstLead;
  assign prefix_limit  = limit_peak_i - PrefixLead;

  // A detection dropped in LISTEN had no search, so its limit is its own
  // T0 - 1343 of this cycle
  assign discard       = accept_i || reject_i;
  assign discard_limit = searching_i ? burst_limit_q : pick_limit;

  // Rule 1 also tests the limit of rule 2, which differs from it for counts
  // about 2^31 apart, so that every valid pick ends before the prefix. The
  // 8, 16 and 32-sample estimates serve rule 2 only, because rule 2 then
  // finds a longer one of the same restart.
  for (genvar slot = 0; slot < Depth; slot++) begin : g_test
    assign slot_valid[slot] = slot_q[slot].valid;
    assign slot_before[slot] = slot_q[slot].valid && taken_by(
        slot_q[slot].aged, slot_q[slot].time_index, prefix_limit
    );
    assign slot_early[slot] = slot_before[slot] && !slot_q[slot].short_mark && taken_by(
        slot_q[slot].aged, slot_q[slot].time_index, pick_limit
    );
    assign slot_clean[slot] = slot_q[slot].valid && taken_by(
        slot_q[slot].aged, slot_q[slot].time_index, discard_limit
    );
  end

  assign any_kept  = |slot_valid;
  assign taken_now = slot_q[head_q].valid && (slot_q[head_q].time_index == sample_count_i);

  // Bit n of these vectors is the slot n places behind the head
  always_comb begin
    for (int age = 0; age < Depth; age++) begin
      early_by_age[age]  = slot_early[SlotWidth'(head_q-SlotWidth'(age))];
      before_by_age[age] = slot_before[SlotWidth'(head_q-SlotWidth'(age))];
      valid_by_age[age]  = slot_valid[SlotWidth'(head_q-SlotWidth'(age))];
      clean_by_age[age]  = slot_clean[SlotWidth'(head_q-SlotWidth'(age))];
    end
  end

  // Newest slot of a mask
  function automatic logic [SlotWidth-1:0] newest_age(logic [Depth-1:0] mask);
    for (int age = 0; age < Depth; age++) begin
      if (mask[age]) return SlotWidth'(age);
    end
    return '0;
  endfunction

  // ===========================================================================
  // Pick
  // ===========================================================================
  // The newest slot taken no later than T0 - 1343, else the newest taken no
  // later than T0 - 1279, else none. The steps since come from the running
  // sum of the steps, with a step of this cycle included.
  logic                 pick_early;
  logic                 pick_before;
  logic [SlotWidth-1:0] pick_age;
  logic [SlotWidth-1:0] pick_slot;
  logic [TimeWidth-1:0] pick_time;
  logic                 pick_aged;
  logic [MarkWidth-1:0] pick_since;

  assign pick_early = |early_by_age;
  assign pick_before = pick_early || (|before_by_age);
  assign pick_age = pick_early ? newest_age(early_by_age) : newest_age(before_by_age);
  assign pick_slot = head_q - pick_age;
  assign pick_valid_o = pick_before;
  assign pick_time = slot_q[pick_slot].time_index;
  assign pick_aged = slot_q[pick_slot].aged;
  assign pick_dc_o = pick_before ? slot_q[pick_slot].dc : '0;
  assign pick_since = mark_next - slot_q[pick_slot].mark;

  assign pick_db_o = ($signed(
      pick_since
  ) > MarkMax) ? GainDbWidth'(MarkMax) : ($signed(
      pick_since
  ) < MarkMin) ? GainDbWidth'(MarkMin) : GainDbWidth'(pick_since);

  // ---------------------------------------------------------------------------
  // Slot age
  // ---------------------------------------------------------------------------
  // A slot that a long run of back-to-back bursts keeps in use is marked aged
  // once it is 2^30 samples old, and an aged slot counts as taken before
  // every limit.
  localparam logic [TimeWidth-1:0] AgeLimit = TimeWidth'(1) << (TimeWidth - 2);

  logic [SlotWidth-1:0] age_slot_q;
  logic [TimeWidth-1:0] age_span;
  logic                 age_due;

  assign age_span = sample_count_i - slot_q[age_slot_q].time_index;
  assign age_due  = age_span >= AgeLimit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_slot_q <= '0;
    end else begin
      age_slot_q <= age_slot_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write and discard
  // ---------------------------------------------------------------------------
  // A pass or a rejection keeps the slots taken no later than the later of
  // T0 - 1343 and the pick, latched with the pick. The discarded slots are
  // the newest ones, and the head moves back to the newest slot left, so the
  // next estimates overwrite the discarded ones first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      burst_limit_q <= '0;
      for (int slot = 0; slot < Depth; slot++) begin
        slot_q[slot] <= '0;
      end
    end else begin
      if (latch_i) begin
        burst_limit_q <= (pick_before && !pick_aged && !reached(pick_limit, pick_time)) ?
            pick_time : pick_limit;
      end

      // One slot per cycle is checked for age, so every slot is seen long
      // before its count could compare modulo 2^32 as later than a limit
      if (slot_q[age_slot_q].valid && age_due) begin
        slot_q[age_slot_q].aged <= 1'b1;
      end

      if (discard) begin
        if (|clean_by_age) begin
          head_q <= head_q - newest_age(clean_by_age);
        end
        for (int slot = 0; slot < Depth; slot++) begin
          slot_q[slot].valid <= slot_clean[slot];
        end
      end else if (take) begin
        head_q <= head_q + 1'b1;
        slot_q[SlotWidth'(head_q+1'b1)] <= '{
            valid: 1'b1,
            aged: 1'b0,
            short_mark: early_due && (early_lead_q != EarlyLast),
            time_index: sample_count_i,
            mark: mark_q,
            dc: dc_i
        };
      end
    end
  end

  // ===========================================================================
  // Kept slots after a restart
  // ===========================================================================
  // Slots kept and short marks passed. They feed only the assertions below
  // and the proofs.
  logic [SlotWidth:0] kept_count;
  logic [SlotWidth:0] early_passed;

  always_comb begin
    kept_count = '0;
    for (int slot = 0; slot < Depth; slot++) begin
      kept_count = kept_count + (SlotWidth + 1)'(slot_valid[slot]);
    end
  end

  always_comb begin
    unique case (early_lead_q)
      EarlyWidth'(8):  early_passed = (SlotWidth + 1)'(0);
      EarlyWidth'(16): early_passed = (SlotWidth + 1)'(1);
      EarlyWidth'(32): early_passed = (SlotWidth + 1)'(2);
      default:         early_passed = (SlotWidth + 1)'(3);
    endcase
  end

`ifdef FORMAL
  // Limit of the latest discard
  logic                 discard_q;
  logic [TimeWidth-1:0] discard_limit_q;

  always @(posedge clk_i) begin
    discard_q       <= discard;
    discard_limit_q <= discard_limit;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      dcs_head_kept : assert (!any_kept || slot_valid[head_q]);
      dcs_no_take_on_air : assert (!air_pending_q || !take);
      dcs_no_take_on_hold : assert (!(hold_pending_q || reject_q) || !take);
      dcs_pick_before :
      assert (!pick_valid_o || (slot_valid[pick_slot] && taken_by(
          pick_aged, pick_time, prefix_limit
      )));
      dcs_early_settle : assert (!early_armed_q || settle_armed_q);
      dcs_early_lead :
      assert (!early_armed_q || early_lead_q == EarlyWidth'(8) || early_lead_q == EarlyWidth'(16) ||
              early_lead_q == EarlyWidth'(32) || early_lead_q == EarlyWidth'(64));
      // Every short mark adds at most one slot to an empty ring
      dcs_early_empty : assert (!early_armed_q || kept_count <= early_passed);
    end
  end

  for (genvar slot = 0; slot < Depth; slot++) begin : g_discard_formal
    always @(posedge clk_i) begin
      if (rst_ni && discard_q) begin
        dcs_discard :
        assert (!slot_valid[slot] || taken_by(
            slot_q[slot].aged, slot_q[slot].time_index, discard_limit_q
        ));
      end
    end
  end
`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Kept slots are in sample order behind the head
  for (genvar age = 1; age < Depth; age++) begin : g_order
    a_slots_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_by_age[age] && valid_by_age[age-1] &&
      !slot_q[SlotWidth'(head_q-SlotWidth'(age))].aged |->
      reached(
        slot_q[SlotWidth'(head_q-SlotWidth'(age-1))].time_index,
        slot_q[SlotWidth'(head_q-SlotWidth'(age))].time_index
    ));

    a_slots_distinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_by_age[age] && valid_by_age[age-1] |->
      slot_q[SlotWidth'(head_q-SlotWidth'(age-1))].time_index !=
      slot_q[SlotWidth'(head_q-SlotWidth'(age))].time_index);
  end

  // Every kept slot is marked aged before its count could pass for a later one
  for (genvar slot = 0; slot < Depth; slot++) begin : g_aged
    a_slot_aged :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_q[slot].valid && !slot_q[slot].aged |->
      !(sample_count_i - slot_q[slot].time_index >= (AgeLimit + AgeLimit / 2)));
  end

  // The head is on a kept slot whenever one is kept
  a_head_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_kept |-> slot_valid[head_q]);

  // Nothing is taken while an accepted burst is on the air, nor while the
  // period of a rejected detection runs
  a_no_take_on_air :
  assert property (@(posedge clk_i) disable iff (!rst_ni) air_pending_q |-> !take);

  a_no_take_on_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reject_i || hold_pending_q |-> !take);

  // The period runs to the later end of overlapping rejections
  a_hold_later_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reject_q && hold_pending_q |=> hold_pending_q && reached(
      hold_end_q, $past(reject_end_q)
  ) && reached(
      hold_end_q, $past(hold_end_q)
  ));

  // After a pass or a rejection no kept slot lies after the limit, and every
  // slot up to it is left
  for (genvar slot = 0; slot < Depth; slot++) begin : g_discard
    a_discard :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      discard |=> !slot_valid[slot] || taken_by(
        slot_q[slot].aged, slot_q[slot].time_index, $past(discard_limit)
    ));

    a_discard_keeps :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      discard && slot_clean[slot] |=> slot_valid[slot]);
  end

  // The limit kept for the discard is the later of T0 - 1343 and the pick
  a_keep_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) latch_i && pick_valid_o |=> reached(
      burst_limit_q, $past(pick_limit)
  ) && ($past(
      pick_aged
  ) || reached(
      burst_limit_q, $past(pick_time)
  )));

  // A valid pick is a slot taken no later than T0 - 1279
  a_pick_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) latch_i && pick_valid_o |->
      slot_valid[pick_slot] && taken_by(
      pick_aged, pick_time, prefix_limit
  ));

  a_pick_none :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      latch_i && !pick_valid_o |-> (slot_before == '0) && (pick_dc_o == '0));

  // The pick of rule 1 is the newest kept slot no later than the limit
  a_pick_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) latch_i && pick_early |->
      pick_valid_o && taken_by(
      pick_aged, pick_time, pick_limit
  ));

  for (genvar slot = 0; slot < Depth; slot++) begin : g_pick
    a_pick_newest_early :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      latch_i && pick_early && slot_early[slot] |->
      SlotWidth'(head_q - SlotWidth'(slot)) >= SlotWidth'(head_q - pick_slot));

    // Rule 2: the newest kept slot that ends before the cyclic prefix
    a_pick_newest_before :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      latch_i && !pick_early && slot_before[slot] |->
      SlotWidth'(head_q - SlotWidth'(slot)) >= SlotWidth'(head_q - pick_slot) &&
      taken_by(
        pick_aged, pick_time, prefix_limit
    ));
  end

  // The short marks take only after a restart with an empty ring
  a_early_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart && any_kept |=> !early_armed_q);

  a_early_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_armed_q |-> kept_count <= early_passed);
`endif

endmodule
