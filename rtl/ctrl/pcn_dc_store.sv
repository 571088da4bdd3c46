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

    // sequencer
    input logic                 preroll_i,
    input logic                 track_i,
    input logic                 latch_i,
    input logic [TimeWidth-1:0] limit_peak_i,
    input logic                 accept_i,
    input logic [TimeWidth-1:0] air_end_i,
    input logic [TimeWidth-1:0] freeze_until_i,

    // pick of the latch cycle
    output pcn_iq_vec_t                   pick_dc_o,
    output logic                          pick_kept_o,
    output logic signed [GainDbWidth-1:0] pick_db_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int SnapPeriod = 704;
  localparam int SnapWidth = $clog2(SnapPeriod);
  localparam int SlotWidth = $clog2(Depth);
  localparam logic [TimeWidth-1:0] SettleLead = TimeWidth'(256 + 16);
  localparam logic [TimeWidth-1:0] EarlyLead = TimeWidth'(64);
  localparam logic [TimeWidth-1:0] BurstLead = TimeWidth'(SymSamples + 64 - 1);
  localparam logic [TimeWidth-1:0] PrefixLead = TimeWidth'(SymSamples - 1);
  // The steps since an estimate sum to the gain change but for saturated
  // restores, so ten bits hold any sum between two kept estimates
  localparam int MarkWidth = GainDbWidth + 4;
  localparam logic signed [MarkWidth-1:0] MarkMax = MarkWidth'(31);
  localparam logic signed [MarkWidth-1:0] MarkMin = MarkWidth'(-32);
  localparam int LengthMax = 1024;
  localparam int LengthWidth = $clog2(LengthMax + 1);
  localparam logic [TimeWidth-1:0] StepRun = TimeWidth'(256);

  typedef struct packed {
    logic                   valid;
    logic [TimeWidth-1:0]   time_index;
    logic [MarkWidth-1:0]   mark;
    logic [LengthWidth-1:0] length;
    pcn_iq_vec_t            dc;
  } slot_t;

  function automatic logic reached(logic [TimeWidth-1:0] now, logic [TimeWidth-1:0] mark);
    logic [TimeWidth-1:0] difference;
    difference = now - mark;
    return !difference[TimeWidth-1];
  endfunction

  // ===========================================================================
  // Restarts
  // ===========================================================================
  logic                 started_q;
  logic [TimeWidth-1:0] restart_time_q;
  logic                 settle_armed_q;
  logic                 early_armed_q;
  logic                 first_preroll;
  logic                 restart;
  logic                 settle_due;
  logic                 early_due;

  // air time of the latest accepted burst
  logic                 air_pending_q;
  logic [TimeWidth-1:0] air_end_q;
  logic                 air_over;
  logic                 after_burst_q;

  assign first_preroll = preroll_i && !started_q;
  assign restart       = first_preroll || step_new_i || air_over;
  assign settle_due    = settle_armed_q && reached(sample_count_i, restart_time_q + SettleLead);
  assign early_due     = early_armed_q && reached(sample_count_i, restart_time_q + EarlyLead);

  // A step restarts from the change of the gain word, because the front end
  // restarts its estimators until the new gain reaches the antenna, but the
  // settling windows count from its first sample at the new gain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q      <= 1'b0;
      restart_time_q <= '0;
      settle_armed_q <= 1'b0;
      early_armed_q  <= 1'b0;
    end else begin
      if (first_preroll) begin
        started_q      <= 1'b1;
        restart_time_q <= sample_count_i;
      end else if (step_new_i) begin
        restart_time_q <= step_index_i;
      end else if (air_over) begin
        restart_time_q <= air_end_q;
      end

      if (restart) begin
        settle_armed_q <= 1'b1;
        early_armed_q  <= 1'b1;
      end else begin
        if (settle_due) settle_armed_q <= 1'b0;
        if (early_due) early_armed_q <= 1'b0;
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
  assign dc_restart_o  = air_over;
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

  // ===========================================================================
  // Taking estimates
  // ===========================================================================
  logic [SnapWidth-1:0] snap_count_q;
  logic                 sample_seen_q;
  logic [TimeWidth-1:0] last_count_q;
  logic                 snap_due;
  logic                 any_kept;
  logic                 take;
  logic                 taken_now;
  logic [MarkWidth-1:0] mark_q;
  logic [MarkWidth-1:0] mark_next;

  assign snap_due = sample_seen_q && (snap_count_q == SnapWidth'(SnapPeriod - 1));
  assign mark_next = mark_q + (step_new_i ? MarkWidth'(step_db_i) : '0);

  // Nothing is taken in a restart cycle, nor from the acceptance of a burst
  // until it has left the air, because such an estimate can hold its samples
  // The settling mark can fall one cycle ahead of a snap of the same sample,
  // and only one estimate is kept per sample count
  assign take = !restart && !accept_i && !air_pending_q && !taken_now &&
                (settle_due || (early_due && !any_kept) ||
                 (snap_due && started_q && !settle_armed_q));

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
  // Length of the current estimate
  // ===========================================================================
  // Samples since the latest restart in which the estimators ran, clipped ones
  // included. The strobe is seen one cycle late, as a change of the sample
  // count, so the run and restart of each cycle are held for one cycle. The
  // count after them matches the estimate of the cycle that sees the change.
  logic                   step_open_q;
  logic [  TimeWidth-1:0] step_start_q;
  logic                   step_settling;
  logic                   step_window;
  logic                   run_q;
  logic                   length_restart_q;
  logic                   strobe_seen;
  logic [LengthWidth-1:0] length_q;
  logic [LengthWidth-1:0] length_now;

  // The estimators restart until the step reaches the antenna at STEP_INDEX
  // and then run for 256 samples
  assign step_settling = step_open_q && !reached(sample_count_i, step_start_q);
  assign step_window   = step_open_q && !reached(sample_count_i, step_start_q + StepRun);
  assign strobe_seen   = sample_count_i != last_count_q;

  // A restart of this cycle already counts, so that a search that begins in
  // the cycle in which a step is reported sees the length of that step
  always_comb begin
    length_now = length_q;
    if (length_restart_q || restart) begin
      length_now = '0;
    end else if (strobe_seen && run_q && (length_q != LengthWidth'(LengthMax))) begin
      length_now = length_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_open_q      <= 1'b0;
      step_start_q     <= '0;
      run_q            <= 1'b0;
      length_restart_q <= 1'b0;
      length_q         <= '0;
    end else begin
      if (step_new_i) begin
        step_open_q  <= 1'b1;
        step_start_q <= step_index_i;
      end else if (!step_window) begin
        step_open_q <= 1'b0;
      end
      run_q            <= track_i || step_window;
      length_restart_q <= restart || step_settling;
      length_q         <= length_now;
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
  logic  [LengthWidth-1:0] length_by_age[Depth];

  assign pick_limit   = limit_peak_i - BurstLead;
  assign prefix_limit = limit_peak_i - PrefixLead;

  for (genvar slot = 0; slot < Depth; slot++) begin : g_test
    assign slot_valid[slot] = slot_q[slot].valid;
    assign slot_early[slot] = slot_q[slot].valid && reached(pick_limit, slot_q[slot].time_index);
    assign slot_before[slot] = slot_q[slot].valid && reached(prefix_limit, slot_q[slot].time_index);
    assign slot_clean[slot] = slot_q[slot].valid && reached(burst_limit_q, slot_q[slot].time_index);
  end

  assign any_kept = |slot_valid;
  assign taken_now = slot_q[head_q].valid && (slot_q[head_q].time_index == sample_count_i);

  // Bit n of these vectors is the slot n places behind the head
  always_comb begin
    for (int age = 0; age < Depth; age++) begin
      early_by_age[age] = slot_early[SlotWidth'(head_q-SlotWidth'(age))];
      before_by_age[age] = slot_before[SlotWidth'(head_q-SlotWidth'(age))];
      valid_by_age[age] = slot_valid[SlotWidth'(head_q-SlotWidth'(age))];
      clean_by_age[age] = slot_clean[SlotWidth'(head_q-SlotWidth'(age))];
      length_by_age[age] = slot_q[SlotWidth'(head_q-SlotWidth'(age))].length;
    end
  end

  // Newest slot of a mask
  function automatic logic [SlotWidth-1:0] newest_age(logic [Depth-1:0] mask);
    for (int age = 0; age < Depth; age++) begin
      if (mask[age]) return SlotWidth'(age);
    end
    return '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Write and discard
  // ---------------------------------------------------------------------------
  // When a search passes, the slots taken after the burst's own limit are the
  // newest ones. The head moves back to the newest slot left, so the next
  // estimates overwrite the discarded ones first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      burst_limit_q <= '0;
      for (int slot = 0; slot < Depth; slot++) begin
        slot_q[slot] <= '0;
      end
    end else begin
      if (latch_i) begin
        burst_limit_q <= pick_limit;
      end

      if (accept_i) begin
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
            time_index: sample_count_i,
            mark: mark_q,
            length: length_now,
            dc: dc_i
        };
      end
    end
  end

  // ===========================================================================
  // Pick
  // ===========================================================================
  // The newest slot taken no later than T0 - 1343, else the newest taken no
  // later than T0 - 1279, else the longest of the slots and the current
  // estimate, the newest of equal length. The steps since come from the
  // running sum of the steps, with a step of this cycle included.
  logic                   pick_early;
  logic                   pick_before;
  logic                   pick_current;
  logic [  SlotWidth-1:0] long_age;
  logic [LengthWidth-1:0] long_length;
  logic [  SlotWidth-1:0] pick_slot;
  logic [LengthWidth-1:0] pick_length;
  logic [  MarkWidth-1:0] pick_since;

  // Longest slot by a tree over the ages, to keep the path short. Node n of
  // level l holds the longest slot of ages n x 2^l to (n + 1) x 2^l - 1, so
  // node 2n of the level below is the newer of its two inputs.
  logic                   tree_valid [SlotWidth+1][Depth];
  logic [  SlotWidth-1:0] tree_age   [SlotWidth+1][Depth];
  logic [LengthWidth-1:0] tree_length[SlotWidth+1][Depth];

  always_comb begin
    for (int level = 0; level <= SlotWidth; level++) begin
      for (int node = 0; node < Depth; node++) begin
        tree_valid[level][node]  = 1'b0;
        tree_age[level][node]    = '0;
        tree_length[level][node] = '0;
      end
    end

    for (int age = 0; age < Depth; age++) begin
      tree_valid[0][age]  = valid_by_age[age];
      tree_age[0][age]    = SlotWidth'(age);
      tree_length[0][age] = length_by_age[age];
    end

    for (int level = 1; level <= SlotWidth; level++) begin
      for (int node = 0; node < (Depth >> level); node++) begin
        if (tree_valid[level-1][2*node] &&
            (!tree_valid[level-1][2*node+1] ||
             tree_length[level-1][2*node] >= tree_length[level-1][2*node+1])) begin
          tree_valid[level][node]  = 1'b1;
          tree_age[level][node]    = tree_age[level-1][2*node];
          tree_length[level][node] = tree_length[level-1][2*node];
        end else begin
          tree_valid[level][node]  = tree_valid[level-1][2*node+1];
          tree_age[level][node]    = tree_age[level-1][2*node+1];
          tree_length[level][node] = tree_length[level-1][2*node+1];
        end
      end
    end
  end

  assign long_age    = tree_age[SlotWidth][0];
  assign long_length = tree_length[SlotWidth][0];

  assign pick_early   = |early_by_age;
  // A slot of rule 1 is a slot of rule 2 except for counts about 2^31 apart,
  // where the two modulo tests disagree, so rule 1 is included explicitly
  assign pick_before  = pick_early || (|before_by_age);
  assign pick_current = !pick_before && (!any_kept || length_now >= long_length);
  assign pick_slot    = head_q - (pick_early  ? newest_age(early_by_age) :
                                  pick_before ? newest_age(before_by_age) : long_age);
  assign pick_length  = pick_current ? length_now : slot_q[pick_slot].length;
  assign pick_kept_o  = !pick_current;
  assign pick_dc_o    = pick_current ? dc_i : slot_q[pick_slot].dc;
  assign pick_since   = mark_next - slot_q[pick_slot].mark;
  assign pick_db_o = ($signed(
      pick_since
  ) > MarkMax) ? GainDbWidth'(MarkMax) : ($signed(
      pick_since
  ) < MarkMin) ? GainDbWidth'(MarkMin) : GainDbWidth'(pick_since);

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      dcs_head_kept : assert (!any_kept || slot_valid[head_q]);
      dcs_no_take_on_air : assert (!air_pending_q || !take);
      dcs_length_max : assert (length_q <= LengthWidth'(LengthMax));
    end
  end

  // Rule 3 against every slot
  for (genvar age = 0; age < Depth; age++) begin : g_pick_formal
    always @(posedge clk_i) begin
      if (rst_ni) begin
        dcs_slot_length_max :
        assert (!valid_by_age[age] || length_by_age[age] <= LengthWidth'(LengthMax));
        dcs_pick_longest :
        assert (pick_before || !valid_by_age[age] || length_by_age[age] <= pick_length);
        dcs_pick_newest :
        assert (pick_before || !valid_by_age[age] || pick_current ||
                SlotWidth'(head_q - pick_slot) <= SlotWidth'(age) ||
                length_by_age[age] < pick_length);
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
      valid_by_age[age] && valid_by_age[age-1] |->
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

  // The head is on a kept slot whenever one is kept
  a_head_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_kept |-> slot_valid[head_q]);

  // Nothing is taken while an accepted burst is on the air
  a_no_take_on_air :
  assert property (@(posedge clk_i) disable iff (!rst_ni) air_pending_q |-> !take);

  // After a discard no kept slot lies after the accepted burst's limit
  a_discard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept_i |=> (slot_valid & ~slot_clean) == '0);

  // The pick of rule 1 is the newest kept slot no later than the limit
  a_pick_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) latch_i && pick_early |->
      pick_kept_o && reached(
      pick_limit, slot_q[pick_slot].time_index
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
      reached(prefix_limit, slot_q[pick_slot].time_index));

    // Rule 3: no kept slot is longer than the pick, and none of equal length
    // is newer. The current estimate is newer than every slot.
    a_pick_longest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      latch_i && !pick_before && slot_valid[slot] |-> slot_q[slot].length <= pick_length);

    a_pick_newest_tie :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      latch_i && !pick_before && !pick_current && slot_valid[slot] &&
      SlotWidth'(head_q - SlotWidth'(slot)) < SlotWidth'(head_q - pick_slot) |->
      slot_q[slot].length < pick_length);
  end

  // With no slot kept the current estimate is taken
  a_pick_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      latch_i && !any_kept |-> pick_current && pick_dc_o == dc_i);

  a_length_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) length_q <= LengthWidth'(LengthMax));
`endif

endmodule
