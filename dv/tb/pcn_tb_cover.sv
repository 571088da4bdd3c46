// =============================================================================
// pcn_tb_cover.sv : cover points of acquisition and burst scheduling
// =============================================================================

module pcn_tb_cover
  import pcn_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  localparam int IfoLanes       = 4;
  localparam int TuserJobFirst  = 3;
  localparam int TuserLost      = 5;
  localparam int TuserStartLsb  = 6;
  localparam int StartScWidth   = TuserWidth - TuserStartLsb;
  localparam int FirstPilotBins = 161;
  localparam int LatePilotBin   = FirstPilotBins - PilotSpacing;
  localparam int SerialLast     = (1 << SerialWidth) - 1;

  // ---------------------------------------------------------------------------
  // Cover samples
  // ---------------------------------------------------------------------------
  int cov_wrap_group;
  int cov_pair_nsym;
  bit cov_contrast_reject;
  bit cov_clip_exclusion;
  bit cov_serial_wrap;
  bit cov_charge_decides;
  bit cov_training_step;

  // Pilot group of START_SC (1 upper, -1 lower) when the first outer pilot
  // leaves in the last pilot spacing before the other group takes over
  covergroup cg_order_wrap;
    cp_group: coverpoint cov_wrap_group {bins upper = {1}; bins lower = {-1};}
  endgroup

  // Length of the first burst of a pair whose second cyclic prefix starts
  // within one cyclic prefix of the first burst's end
  covergroup cg_pair;
    cp_first_nsym: coverpoint cov_pair_nsym {bins one = {1}; bins more = {[2 : 1023]};}
  endgroup

  covergroup cg_acceptance;
    cp_contrast_reject: coverpoint cov_contrast_reject {bins seen = {1};}
    cp_clip_exclusion: coverpoint cov_clip_exclusion {bins seen = {1};}
  endgroup

  covergroup cg_schedule;
    cp_serial_wrap: coverpoint cov_serial_wrap {bins seen = {1};}
    cp_training_step: coverpoint cov_training_step {bins seen = {1};}
  endgroup

  covergroup cg_ifo_charge;
    cp_charge_decides: coverpoint cov_charge_decides {bins seen = {1};}
  endgroup

  cg_order_wrap cov_order_wrap = new();
  cg_pair       cov_pair = new();
  cg_acceptance cov_acceptance = new();
  cg_schedule   cov_schedule = new();
  cg_ifo_charge cov_ifo_charge = new();

  // ---------------------------------------------------------------------------
  // LLR order near the pilot-group change
  // ---------------------------------------------------------------------------
  int ifo_eps_int [1 << TagWidth];

  always @(posedge clk_i) begin
    if (tb_top.u_dut.ifo_valid && tb_top.u_dut.ifo.valid)
      ifo_eps_int[tb_top.u_dut.ifo.tag] = int'(tb_top.u_dut.ifo.eps_int);
  end

  always @(posedge clk_i) begin
    int tag;
    int start_sc;
    int pilot_bin;
    if (rst_ni && tb_top.tvalid && tb_top.tready && tb_top.tuser[TuserJobFirst]
        && !tb_top.tuser[TuserLost]) begin
      tag       = int'(tb_top.tuser[TagWidth-1:0]);
      start_sc  = int'($signed(tb_top.tuser[TuserStartLsb+:StartScWidth]));
      pilot_bin = (start_sc - 1 + ifo_eps_int[tag] + 2 * FftSize) % FftSize;
      if (pilot_bin >= LatePilotBin && pilot_bin < FirstPilotBins) begin
        cov_wrap_group = (start_sc > 0) ? 1 : -1;
        cov_order_wrap.sample();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bursts handed to the receive side
  // ---------------------------------------------------------------------------
  bit                     last_valid;
  logic [TimeWidth-1:0]   last_end;
  int                     last_nsym;
  logic [SerialWidth-1:0] last_serial;

  always @(posedge clk_i) begin
    pcn_burst_t burst;
    int         gap;
    if (!rst_ni) begin
      last_valid = 1'b0;
    end else if (tb_top.u_dut.burst_valid && tb_top.u_dut.burst_ready) begin
      burst = tb_top.u_dut.burst;

      // cyclic prefix start against the previous burst's end
      if (last_valid) begin
        gap = int'($signed(burst.timing_index - TimeWidth'(CpLen) - last_end));
        if (gap >= -CpLen && gap <= CpLen + 32) begin
          cov_pair_nsym = last_nsym;
          cov_pair.sample();
        end
      end

      cov_serial_wrap   = last_valid && (last_serial == SerialWidth'(SerialLast))
                        && (burst.ctx.serial == '0);
      cov_training_step = burst.cond.step_valid
                        && ((burst.cond.step_index - burst.timing_index) >= 1)
                        && ((burst.cond.step_index - burst.timing_index) < FftSize);
      cov_schedule.sample();

      last_valid  = 1'b1;
      last_end    = burst.timing_index + TimeWidth'(FftSize)
                  + TimeWidth'(burst.ctx.nsym) * TimeWidth'(SymSamples);
      last_nsym   = int'(burst.ctx.nsym);
      last_serial = burst.ctx.serial;
    end
  end

  // ---------------------------------------------------------------------------
  // Fine search results
  // ---------------------------------------------------------------------------
  logic [15:0]       search_thresh;
  logic [NumAnt-1:0] search_mask;

  always @(posedge clk_i) begin
    if (tb_top.u_dut.fine_req_valid && tb_top.u_dut.fine_req_ready) begin
      search_thresh = tb_top.u_dut.fine_req.fine_thresh;
      search_mask   = tb_top.u_dut.fine_req.ant_mask;
    end
  end

  // The metric passes the threshold, so only the contrast test can refuse it.
  always @(posedge clk_i) begin
    if (rst_ni && tb_top.u_dut.fine_rsp_valid) begin
      cov_contrast_reject = !tb_top.u_dut.fine_rsp.pass
                          && (tb_top.u_dut.fine_rsp.metric_peak >= search_thresh);
      cov_clip_exclusion  = tb_top.u_dut.fine_rsp.pass
                          && ((tb_top.u_dut.fine_rsp.sat_mask & search_mask) != '0);
      cov_acceptance.sample();
    end
  end

  // ---------------------------------------------------------------------------
  // Integer-offset decision against the ratio metric alone
  // ---------------------------------------------------------------------------
  // The search's own Lambda differences are summed from zero at the first
  // shift. The constant Lambda of that shift changes no comparison.
  longint ratio_total;
  longint ratio_best;
  int     ratio_shift;
  int     ratio_magnitude;

  function automatic bit ratio_beats(longint metric, int shift, int magnitude);
    if (metric != ratio_best) return metric > ratio_best;
    if (magnitude != ratio_magnitude) return magnitude < ratio_magnitude;
    return shift < ratio_shift;
  endfunction

  always @(posedge clk_i) begin
    int step;
    int shift;
    int magnitude;
    if (tb_top.u_dut.u_ifo.first_ready_q) begin
      ratio_total     = 0;
      ratio_best      = 0;
      ratio_shift     = int'(tb_top.u_dut.u_ifo.first_shift);
      ratio_magnitude = (ratio_shift < 0) ? -ratio_shift : ratio_shift;
    end else if (tb_top.u_dut.u_ifo.product_valid_q && tb_top.u_dut.u_ifo.product_active_q) begin
      for (int lane = 0; lane < IfoLanes; lane++) begin
        ratio_total += longint'(tb_top.u_dut.u_ifo.lambda_delta_q[lane]);
        step      = 4 * int'(tb_top.u_dut.u_ifo.product_cycle_q) + lane + 1;
        shift     = int'(tb_top.u_dut.u_ifo.first_shift) + step;
        magnitude = (shift < 0) ? -shift : shift;
        if (step <= int'(tb_top.u_dut.u_ifo.steps) && ratio_beats(ratio_total, shift, magnitude)) begin
          ratio_best      = ratio_total;
          ratio_shift     = shift;
          ratio_magnitude = magnitude;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && tb_top.u_dut.ifo_valid && tb_top.u_dut.ifo.valid) begin
      cov_charge_decides = (tb_top.u_dut.u_ifo.charge_q != '0)
                         && (int'(tb_top.u_dut.ifo.eps_int) != ratio_shift);
      cov_ifo_charge.sample();
    end
  end

endmodule
