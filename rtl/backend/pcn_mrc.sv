// =============================================================================
// pcn_mrc.sv : maximum-ratio combining, equalization and CSI weight
// =============================================================================

module pcn_mrc
  import pcn_pkg::*;
#(
    parameter type req_t   = pcn_eq_req_t,
    parameter type rsp_t   = pcn_eq_rsp_t,
    parameter type pilot_t = pcn_pilot_t
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   eq_valid_i,
    input  req_t   eq_i,
    output logic   eq_ready_o,
    output logic   data_valid_o,
    output rsp_t   data_o,
    input  logic   data_ready_i,
    output logic   pilot_valid_o,
    output pilot_t pilot_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int ProductWidth = 2 * SampleWidth;
  localparam int SumWidth = ProductWidth + 1;
  localparam int ZWidth = SumWidth + 2;
  localparam int RecipWidth = 18;
  localparam int ShiftWidth = 5;
  localparam int RecipStages = 7;
  localparam int ScaleWidth = 16;
  localparam int ScaledWidth = 18;
  localparam int ScaledDrop = 16;
  localparam int OffsetWidth = 7;
  localparam int NormWidth = 22;
  localparam int NormGuard = 12;
  localparam int WideWidth = ZWidth + NormGuard;
  localparam int FinalShift = 20;
  localparam int FinalWidth = NormWidth + ScaledWidth + 1;
  localparam int WeightWidth = 8;
  localparam int DivWidth = CsiWidth + WeightWidth + 1;
  localparam int WeightStages = WeightWidth + 1;
  localparam int PadStages = RecipStages + 4 - WeightStages;
  localparam int Depth = 8;
  localparam int PtrWidth = $clog2(Depth);
  localparam int CountWidth = PtrWidth + 1;
  localparam int DataCountWidth = $clog2(NumData + 1);
  localparam int PilotCountWidth = $clog2(NumPilots + 1);

  // PAM scale sqrt(2(M-1)/3) as mantissa in [2^15, 2^16) and its exponent
  localparam logic [ScaleWidth-1:0] ScaleUnit = 16'd32768;  // 1, 2^15
  localparam logic [ScaleWidth-1:0] ScaleQpsk = 16'd46341;  // sqrt(2), 2^15
  localparam logic [ScaleWidth-1:0] ScaleQam16 = 16'd51811;  // sqrt(10), 2^14
  localparam logic [ScaleWidth-1:0] ScaleQam64 = 16'd53090;  // sqrt(42), 2^13
  localparam logic [ScaleWidth-1:0] ScaleQam256 = 16'd53405;  // sqrt(170), 2^12

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [ZWidth-1:0] z_t;

  typedef struct packed {
    z_t       re;
    z_t       im;
    logic     pilot;
    pcn_mcs_e mcs;
  } recip_user_t;

  typedef struct packed {
    logic signed [FreqWidth-1:0] freq;
    logic                        pilot;
    logic                        pilot_sign;
    logic                        first;
    logic                        final_bin;
    logic signed [FreqWidth-1:0] start_sc;
    pcn_sym_desc_t               desc;
  } meta_t;

  typedef struct packed {
    pcn_iq_t                value;
    logic [WeightWidth-1:0] weight;
  } result_t;

  // ---------------------------------------------------------------------------
  // Input hold and antenna schedule
  // ---------------------------------------------------------------------------
  logic                         accept;
  logic                         busy_q;
  logic        [           1:0] ant_q;
  logic                         last_ant;
  logic        [CountWidth-1:0] outstanding_q;
  logic                         out_pop;

  pcn_iq_vec_t                  hold_y;
  pcn_iq_vec_t                  hold_h;
  logic        [    NumAnt-1:0] hold_mask;
  logic        [  CsiWidth-1:0] hold_csi;
  logic        [  CsiWidth-1:0] hold_csi_ref;
  logic                         hold_pilot;
  pcn_mcs_e                     hold_mcs;

  assign last_ant   = ant_q == 2'(NumAnt - 1);
  assign eq_ready_o = (!busy_q || last_ant) && (outstanding_q < CountWidth'(Depth));
  assign accept     = eq_valid_i && eq_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      ant_q  <= '0;
    end else if (accept) begin
      busy_q <= 1'b1;
      ant_q  <= '0;
    end else if (busy_q) begin
      busy_q <= !last_ant;
      ant_q  <= ant_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      hold_y       <= eq_i.y;
      hold_h       <= eq_i.h;
      hold_mask    <= eq_i.desc.ctx.ant_mask;
      hold_csi     <= eq_i.csi;
      hold_csi_ref <= eq_i.csi_ref;
      hold_pilot   <= eq_i.pilot;
      hold_mcs     <= eq_i.desc.ctx.mcs;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + CountWidth'(accept) - CountWidth'(out_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Complex multiply, one antenna per cycle
  // ---------------------------------------------------------------------------
  pcn_iq_t  sel_y;
  pcn_iq_t  sel_h;
  product_t prod_rr;
  product_t prod_ii;
  product_t prod_ri;
  product_t prod_ir;
  logic     mul_valid_q;
  logic     mul_first_q;
  logic     mul_last_q;

  always_comb begin
    sel_y = hold_y[ant_q];
    sel_h = hold_mask[ant_q] ? hold_h[ant_q] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= busy_q;
    end
  end

  always_ff @(posedge clk_i) begin
    prod_rr     <= sel_h.re * sel_y.re;
    prod_ii     <= sel_h.im * sel_y.im;
    prod_ri     <= sel_h.re * sel_y.im;
    prod_ir     <= sel_h.im * sel_y.re;
    mul_first_q <= ant_q == 2'd0;
    mul_last_q  <= last_ant;
  end

  // ---------------------------------------------------------------------------
  // conj(H) Y
  // ---------------------------------------------------------------------------
  sum_t sum_re;
  sum_t sum_im;
  logic sum_valid_q;
  logic sum_first_q;
  logic sum_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= mul_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_re      <= SumWidth'(prod_rr) + SumWidth'(prod_ii);
    sum_im      <= SumWidth'(prod_ri) - SumWidth'(prod_ir);
    sum_first_q <= mul_first_q;
    sum_last_q  <= mul_last_q;
  end

  // ---------------------------------------------------------------------------
  // Antenna accumulation
  // ---------------------------------------------------------------------------
  z_t   acc_re;
  z_t   acc_im;
  logic z_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z_valid_q <= 1'b0;
    end else begin
      z_valid_q <= sum_valid_q && sum_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      acc_re <= (sum_first_q ? z_t'(0) : acc_re) + ZWidth'(sum_re);
      acc_im <= (sum_first_q ? z_t'(0) : acc_im) + ZWidth'(sum_im);
    end
  end

  // The CSI copy is taken while the last antenna is multiplied. The next
  // subcarrier's last antenna comes four cycles later, after z has left.
  // A pilot is divided by CSI_ref instead of its own CSI, so the tracking
  // loop sums the pilots weighted by their CSI.
  logic     [CsiWidth-1:0] csi_cap;
  logic     [CsiWidth-1:0] csi_ref_cap;
  logic     [CsiWidth-1:0] divisor_cap;
  logic                    pilot_cap;
  pcn_mcs_e                mcs_cap;

  always_ff @(posedge clk_i) begin
    if (busy_q && last_ant) begin
      csi_cap     <= hold_csi;
      csi_ref_cap <= hold_csi_ref;
      divisor_cap <= hold_pilot ? hold_csi_ref : hold_csi;
      pilot_cap   <= hold_pilot;
      mcs_cap     <= hold_mcs;
    end
  end

  // ---------------------------------------------------------------------------
  // Reciprocal of CSI or CSI_ref
  // ---------------------------------------------------------------------------
  recip_user_t                  recip_in_user;
  recip_user_t                  recip_out_user;
  logic                         recip_out_valid;
  logic        [RecipWidth-1:0] recip_out;
  logic        [ShiftWidth-1:0] recip_shift;
  logic                         recip_zero;

  always_comb begin
    recip_in_user.re    = acc_re;
    recip_in_user.im    = acc_im;
    recip_in_user.pilot = pilot_cap;
    recip_in_user.mcs   = mcs_cap;
  end

  pcn_recip #(
      .user_t(recip_user_t)
  ) u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (z_valid_q),
      .in_value_i (divisor_cap),
      .in_user_i  (recip_in_user),
      .out_valid_o(recip_out_valid),
      .out_recip_o(recip_out),
      .out_shift_o(recip_shift),
      .out_zero_o (recip_zero),
      .out_user_o (recip_out_user)
  );

  // ---------------------------------------------------------------------------
  // Scale by 1/CSI and the PAM factor
  // ---------------------------------------------------------------------------
  logic        [           ScaleWidth-1:0] scale;
  logic        [             ExpWidth-1:0] scale_exp;
  // verilator lint_off UNUSEDSIGNAL
  // Low product bits are below the scaled reciprocal's precision
  logic        [RecipWidth+ScaleWidth-1:0] scaled_full;
  // verilator lint_on UNUSEDSIGNAL
  logic        [          ScaledWidth-1:0] scaled_r1;
  logic signed [          OffsetWidth-1:0] offset_r1;
  z_t                                      z_re_r1;
  z_t                                      z_im_r1;
  logic                                    zero_r1;
  logic                                    valid_r1;

  always_comb begin
    if (recip_out_user.pilot) begin
      scale     = ScaleUnit;
      scale_exp = 4'd15;
    end else begin
      case (recip_out_user.mcs)
        MCS_QPSK: begin
          scale     = ScaleQpsk;
          scale_exp = 4'd15;
        end
        MCS_QAM16: begin
          scale     = ScaleQam16;
          scale_exp = 4'd14;
        end
        MCS_QAM64: begin
          scale     = ScaleQam64;
          scale_exp = 4'd13;
        end
        default: begin
          scale     = ScaleQam256;
          scale_exp = 4'd12;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_r1 <= 1'b0;
    end else begin
      valid_r1 <= recip_out_valid;
    end
  end

  // value = z x scaled x 2^(4 - shift - exp), split into a pre-shift of z and
  // a fixed final shift so that the product stays small
  always_ff @(posedge clk_i) begin
    scaled_full <= recip_out * scale;
    offset_r1   <= OffsetWidth'(recip_shift) + OffsetWidth'(scale_exp) - OffsetWidth'(24);
    z_re_r1     <= recip_out_user.re;
    z_im_r1     <= recip_out_user.im;
    zero_r1     <= recip_zero;
  end

  assign scaled_r1 = scaled_full[ScaledDrop+:ScaledWidth];

  // ---------------------------------------------------------------------------
  // Pre-shift of z with saturation
  // ---------------------------------------------------------------------------
  localparam logic signed [NormWidth-1:0] NormMax = {1'b0, {(NormWidth - 1) {1'b1}}};
  localparam logic signed [NormWidth-1:0] NormMin = {1'b1, {(NormWidth - 1) {1'b0}}};

  function automatic logic signed [NormWidth-1:0] normalize(z_t value,
                                                            logic signed [OffsetWidth-1:0] offset);
    logic signed [  WideWidth-1:0] wide;
    logic        [OffsetWidth-1:0] amount;
    amount = OffsetWidth'(offset + OffsetWidth'(NormGuard));
    wide   = $signed({value, {NormGuard{1'b0}}}) >>> amount;
    if (wide > WideWidth'(NormMax)) begin
      return NormMax;
    end else if (wide < WideWidth'(NormMin)) begin
      return NormMin;
    end
    return wide[NormWidth-1:0];
  endfunction

  logic signed [NormWidth-1:0] norm_re_r2;
  logic signed [NormWidth-1:0] norm_im_r2;
  logic signed [ScaledWidth:0] scaled_r2;
  logic                        zero_r2;
  logic                        valid_r2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_r2 <= 1'b0;
    end else begin
      valid_r2 <= valid_r1;
    end
  end

  always_ff @(posedge clk_i) begin
    norm_re_r2 <= normalize(z_re_r1, offset_r1);
    norm_im_r2 <= normalize(z_im_r1, offset_r1);
    scaled_r2  <= {1'b0, scaled_r1};
    zero_r2    <= zero_r1;
  end

  // ---------------------------------------------------------------------------
  // Final product
  // ---------------------------------------------------------------------------
  logic signed [FinalWidth-1:0] final_re_r3;
  logic signed [FinalWidth-1:0] final_im_r3;
  logic                         zero_r3;
  logic                         valid_r3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_r3 <= 1'b0;
    end else begin
      valid_r3 <= valid_r2;
    end
  end

  always_ff @(posedge clk_i) begin
    final_re_r3 <= norm_re_r2 * scaled_r2;
    final_im_r3 <= norm_im_r2 * scaled_r2;
    zero_r3     <= zero_r2;
  end

  // ---------------------------------------------------------------------------
  // Round and saturate
  // ---------------------------------------------------------------------------
  localparam logic signed [FinalWidth-1:0] FinalHalf = FinalWidth'(1) <<< (FinalShift - 1);
  localparam int RoundedWidth = FinalWidth - FinalShift;

  function automatic logic signed [SampleWidth-1:0] round_sat(logic signed [FinalWidth-1:0] value);
    // verilator lint_off UNUSEDSIGNAL
    // Fraction bits drop out after rounding
    logic signed [  FinalWidth-1:0] biased;
    // verilator lint_on UNUSEDSIGNAL
    logic signed [RoundedWidth-1:0] rounded;
    biased  = value + FinalHalf;
    rounded = biased[FinalWidth-1:FinalShift];
    if (rounded > RoundedWidth'(2 ** (SampleWidth - 1) - 1)) begin
      return {1'b0, {(SampleWidth - 1) {1'b1}}};
    end else if (rounded < -RoundedWidth'(2 ** (SampleWidth - 1))) begin
      return {1'b1, {(SampleWidth - 1) {1'b0}}};
    end
    return rounded[SampleWidth-1:0];
  endfunction

  pcn_iq_t value_r4;
  logic    valid_r4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_r4 <= 1'b0;
    end else begin
      valid_r4 <= valid_r3;
    end
  end

  always_ff @(posedge clk_i) begin
    value_r4.re <= zero_r3 ? '0 : round_sat(final_re_r3);
    value_r4.im <= zero_r3 ? '0 : round_sat(final_im_r3);
  end

  // ---------------------------------------------------------------------------
  // Weight, 16 x CSI / CSI_ref by restoring division
  // ---------------------------------------------------------------------------
  logic [WeightStages:0]                  div_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // The last stage's remainder and divisor are not needed
  logic [WeightStages:0][   DivWidth-1:0] div_rem_q;
  logic [WeightStages:0][   CsiWidth-1:0] div_den_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [WeightStages:0][WeightWidth-1:0] div_quot_q;
  logic [WeightStages:0]                  div_sat_q;

  assign div_valid_q[0] = z_valid_q;
  assign div_rem_q[0]   = DivWidth'({csi_cap, 4'b0000});
  assign div_den_q[0]   = csi_ref_cap;
  assign div_quot_q[0]  = '0;
  assign div_sat_q[0]   = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_valid_q[WeightStages:1] <= '0;
    end else begin
      div_valid_q[WeightStages:1] <= div_valid_q[WeightStages-1:0];
    end
  end

  // Stage 1 saturates at 255 when 16 CSI >= 256 CSI_ref, which also covers a
  // zero reference
  always_ff @(posedge clk_i) begin
    div_rem_q[1]  <= div_rem_q[0];
    div_den_q[1]  <= div_den_q[0];
    div_quot_q[1] <= '0;
    div_sat_q[1]  <= div_rem_q[0] >= (DivWidth'(div_den_q[0]) << WeightWidth);
  end

  for (genvar stage = 2; stage <= WeightStages; stage++) begin : g_div
    localparam int Bit = WeightStages - stage;
    logic [DivWidth:0] trial;

    assign trial = {1'b0, div_rem_q[stage-1]} - ((DivWidth + 1)'(div_den_q[stage-1]) << Bit);

    always_ff @(posedge clk_i) begin
      div_den_q[stage]  <= div_den_q[stage-1];
      div_sat_q[stage]  <= div_sat_q[stage-1];
      div_rem_q[stage]  <= trial[DivWidth] ? div_rem_q[stage-1] : trial[DivWidth-1:0];
      div_quot_q[stage] <= div_quot_q[stage-1] | (trial[DivWidth] ? '0 : WeightWidth'(1) << Bit);
    end
  end

  // Align the weight with the value
  logic [PadStages:0]                  pad_valid_q;
  logic [PadStages:0][WeightWidth-1:0] pad_weight_q;

  assign pad_valid_q[0]  = div_valid_q[WeightStages];
  assign pad_weight_q[0] = div_sat_q[WeightStages] ? '1 : div_quot_q[WeightStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_valid_q[PadStages:1] <= '0;
    end else begin
      pad_valid_q[PadStages:1] <= pad_valid_q[PadStages-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    pad_weight_q[PadStages:1] <= pad_weight_q[PadStages-1:0];
  end

  // ---------------------------------------------------------------------------
  // First and last data and pilot subcarrier of each symbol
  // ---------------------------------------------------------------------------
  logic  [ DataCountWidth-1:0] data_count_q;
  logic  [PilotCountWidth-1:0] pilot_count_q;
  logic  [ DataCountWidth-1:0] data_count;
  logic  [PilotCountWidth-1:0] pilot_count;
  meta_t                       meta_in;

  assign data_count  = eq_i.first ? '0 : data_count_q;
  assign pilot_count = eq_i.first ? '0 : pilot_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_count_q  <= '0;
      pilot_count_q <= '0;
    end else if (accept) begin
      data_count_q  <= data_count + DataCountWidth'(!eq_i.pilot);
      pilot_count_q <= pilot_count + PilotCountWidth'(eq_i.pilot);
    end
  end

  always_comb begin
    meta_in.freq       = eq_i.freq;
    meta_in.pilot      = eq_i.pilot;
    meta_in.pilot_sign = eq_i.pilot_sign;
    meta_in.start_sc   = eq_i.start_sc;
    meta_in.desc       = eq_i.desc;
    if (eq_i.pilot) begin
      meta_in.first     = pilot_count == '0;
      meta_in.final_bin = pilot_count == PilotCountWidth'(NumPilots - 1);
    end else begin
      meta_in.first     = data_count == '0;
      meta_in.final_bin = data_count == DataCountWidth'(NumData - 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Meta and result queues
  // ---------------------------------------------------------------------------
  meta_t                    meta_mem       [Depth];
  result_t                  result_mem     [Depth];
  logic    [  PtrWidth-1:0] meta_wr_q;
  logic    [  PtrWidth-1:0] result_wr_q;
  logic    [  PtrWidth-1:0] rd_q;
  logic    [CountWidth-1:0] result_count_q;
  logic                     result_push;
  result_t                  result_in;
  meta_t                    meta_head;
  result_t                  result_head;
  logic                     out_avail;

  assign result_push      = valid_r4;
  assign result_in.value  = value_r4;
  assign result_in.weight = pad_weight_q[PadStages];

  always_ff @(posedge clk_i) begin
    if (accept) begin
      meta_mem[meta_wr_q] <= meta_in;
    end
    if (result_push) begin
      result_mem[result_wr_q] <= result_in;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_wr_q      <= '0;
      result_wr_q    <= '0;
      rd_q           <= '0;
      result_count_q <= '0;
    end else begin
      meta_wr_q      <= meta_wr_q + PtrWidth'(accept);
      result_wr_q    <= result_wr_q + PtrWidth'(result_push);
      rd_q           <= rd_q + PtrWidth'(out_pop);
      result_count_q <= result_count_q + CountWidth'(result_push) - CountWidth'(out_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign meta_head     = meta_mem[rd_q];
  assign result_head   = result_mem[rd_q];
  assign out_avail     = result_count_q != '0;

  assign data_valid_o  = out_avail && !meta_head.pilot;
  assign pilot_valid_o = out_avail && meta_head.pilot;
  assign out_pop       = pilot_valid_o || (data_valid_o && data_ready_i);

  always_comb begin
    data_o             = '0;
    data_o.value       = result_head.value;
    data_o.weight      = result_head.weight;
    data_o.freq        = meta_head.freq;
    data_o.first       = meta_head.first;
    data_o.final_bin   = meta_head.final_bin;
    data_o.start_sc    = meta_head.start_sc;
    data_o.desc        = meta_head.desc;

    pilot_o            = '0;
    pilot_o.value      = result_head.value;
    pilot_o.freq       = meta_head.freq;
    pilot_o.pilot_sign = meta_head.pilot_sign;
    pilot_o.first      = meta_head.first;
    pilot_o.final_bin  = meta_head.final_bin;
    pilot_o.desc       = meta_head.desc;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  eq_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eq_valid_i && !eq_ready_o |=> eq_valid_i && $stable(
      eq_i
  ))
  else $error("equalizer request changed before it was accepted");

  data_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_valid_o && !data_ready_i |=> data_valid_o && $stable(
      data_o
  ))
  else $error("equalizer response changed before it was taken");

  weight_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pad_valid_q[PadStages] == valid_r4)
  else $error("weight and value pipelines out of step");

  result_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_push |-> result_count_q < CountWidth'(Depth) || out_pop)
  else $error("result queue overflow");

  outstanding_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding_q <= CountWidth'(Depth) && result_count_q <= outstanding_q)
  else $error("outstanding count out of range");

  symbol_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && eq_i.final_bin |->
      data_count + DataCountWidth'(!eq_i.pilot) == DataCountWidth'(NumData) &&
      pilot_count + PilotCountWidth'(eq_i.pilot) == PilotCountWidth'(NumPilots))
  else $error("symbol without 825 data and 55 pilot subcarriers");
`endif

endmodule
