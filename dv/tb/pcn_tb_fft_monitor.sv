// =============================================================================
// pcn_tb_fft_monitor.sv : FFT input order check and FFT record
// =============================================================================

module pcn_tb_fft_monitor
  import pcn_pkg::*;
  import pcn_tb_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input logic         in_valid_i,
  input logic         in_ready_i,
  input pcn_tsample_t in_i,
  input logic         out_valid_i,
  input logic         out_ready_i,
  input pcn_fbin_t    out_i
);

  localparam int BlockTransfers = NumAnt * FftSize;

  int unsigned          position;
  pcn_sym_desc_t        block_desc;
  string                block_problem;
  bit                   burst_seen[NumTags];
  logic [NsymWidth-1:0] burst_index[NumTags];

  function automatic void clear_state();
    position      = 0;
    block_problem = "";
    for (int t = 0; t < NumTags; t++) burst_seen[t] = 1'b0;
  endfunction

  initial clear_state();

  // Blocks of one burst must come as training, data 1..NSYM, then flush.
  function automatic void open_block(pcn_sym_desc_t desc);
    logic [TagWidth-1:0] tag;
    tag        = desc.ctx.tag;
    block_desc = desc;
    case (desc.kind)
      SYM_TRAINING: begin
        tb_check(desc.index == 0, $sformatf("FFT: training block of tag %0d has index %0d", tag,
                                            desc.index));
        burst_seen[tag]  = 1'b1;
        burst_index[tag] = 0;
      end
      SYM_DATA: begin
        tb_check(burst_seen[tag] && desc.index == burst_index[tag] + 1,
                 $sformatf("FFT: data block %0d of tag %0d follows block %0d", desc.index, tag,
                           burst_index[tag]));
        burst_index[tag] = desc.index;
      end
      SYM_FLUSH: ;
      default: tb_fail($sformatf("FFT: block of unknown kind %0d", desc.kind));
    endcase
    if (rec_fft_en) $fdisplay(fd_fft, "%0d S %0d %0d %0d", cycle, tag, desc.index, desc.kind);
  endfunction

  function automatic void take_input();
    int                  re;
    int                  im;
    logic [1:0]          ant_expected;
    logic [BinWidth-1:0] offset_expected;

    if (in_i.first && position != 0) begin
      tb_fail($sformatf("FFT: block cut short after %0d transfers", position));
      position = 0;
    end
    if (position == 0) begin
      block_problem = "";
      open_block(in_i.desc);
    end

    if (rec_fft_en) begin
      re = int'(in_i.data.re);
      im = int'(in_i.data.im);
      $fdisplay(fd_fft, "%0d I %0d %0d %0d %0d", cycle, in_i.ant, in_i.offset, re, im);
    end

    ant_expected    = 2'(position % NumAnt);
    offset_expected = bit_reverse(BinWidth'(position / NumAnt));
    if (block_problem == "") begin
      if (in_i.ant != ant_expected || in_i.offset != offset_expected)
        block_problem = $sformatf("transfer %0d carries antenna %0d offset %0d, expected %0d %0d",
                                  position, in_i.ant, in_i.offset, ant_expected, offset_expected);
      else if (in_i.first != (position == 0))
        block_problem = $sformatf("first %0d on transfer %0d", in_i.first, position);
      else if (in_i.final_sample != (position == BlockTransfers - 1))
        block_problem = $sformatf("final_sample %0d on transfer %0d", in_i.final_sample, position);
      else if (in_i.desc.ctx.tag != block_desc.ctx.tag || in_i.desc.index != block_desc.index ||
               in_i.desc.kind != block_desc.kind)
        block_problem = $sformatf("descriptor changes on transfer %0d", position);
      else if (in_i.desc.kind == SYM_FLUSH && in_i.data != '0)
        block_problem = $sformatf("flush transfer %0d is not zero", position);
    end

    position++;
    if (position == BlockTransfers) begin
      seen_fft_blocks++;
      tb_check(block_problem == "", $sformatf("FFT: block %0d of tag %0d: %s", block_desc.index,
                                              block_desc.ctx.tag, block_problem));
      position = 0;
    end
  endfunction

  function automatic void take_output();
    int re;
    int im;
    re = int'(out_i.data.re);
    im = int'(out_i.data.im);
    $fdisplay(fd_fft, "%0d O %0d %0d %0d %0d %0d %0d", cycle, out_i.ant, out_i.bin, re, im,
              out_i.desc.ctx.fft_exp, out_i.sat);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_state();
    end else begin
      if (in_valid_i && in_ready_i) take_input();
      if (rec_fft_en && out_valid_i && out_ready_i) take_output();
    end
  end

endmodule
