// =============================================================================
// pcn_fine_stream.sv : in-order sample queue of one read direction
// =============================================================================

module pcn_fine_stream #(
    parameter  int Depth      = 16,
    parameter  bit Descending = 1'b0,
    localparam int SlotWidth  = $clog2(Depth),
    localparam int CountWidth = $clog2(Depth + 1)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    // allocation at request commit
    input  logic                                  alloc_i,
    input  logic                 [           1:0] alloc_mask_i,
    output logic                 [ SlotWidth-1:0] alloc_slot_o,
    output logic                 [CountWidth-1:0] free_o,
    // fill from the read response
    input  logic                                  fill_i,
    input  logic                 [ SlotWidth-1:0] fill_slot_i,
    input  pcn_pkg::pcn_iq_vec_t [           1:0] fill_data_i,
    // samples in stream order
    output logic                                  sample_valid_o,
    output pcn_pkg::pcn_iq_vec_t                  sample_o,
    input  logic                                  pop_i
);

  import pcn_pkg::*;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  pcn_iq_vec_t [           1:0] data_q      [Depth];
  logic        [           1:0] mask_q      [Depth];
  logic        [     Depth-1:0] filled_q;

  logic        [ SlotWidth-1:0] read_ptr_q;
  logic        [ SlotWidth-1:0] write_ptr_q;
  logic        [CountWidth-1:0] count_q;
  logic                         second_q;

  logic        [           1:0] head_mask;
  logic                         head_half;
  logic                         head_last;
  logic                         entry_pop;

  assign alloc_slot_o   = write_ptr_q;
  assign free_o         = CountWidth'(Depth) - count_q;
  assign head_mask      = mask_q[read_ptr_q];
  assign sample_valid_o = (count_q != '0) && filled_q[read_ptr_q];

  // Ascending order takes the even sample first and descending order the odd
  // one. A pair whose first sample lies outside the sequence starts on the
  // other half.
  if (Descending) begin : g_descending
    assign head_half = second_q ? 1'b0 : head_mask[1];
  end else begin : g_ascending
    assign head_half = second_q ? 1'b1 : !head_mask[0];
  end

  assign head_last = second_q || (head_mask != 2'b11);
  assign sample_o  = data_q[read_ptr_q][head_half];
  assign entry_pop = pop_i && head_last;

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
      second_q    <= 1'b0;
      filled_q    <= '0;
    end else if (clear_i) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
      second_q    <= 1'b0;
      filled_q    <= '0;
    end else begin
      if (alloc_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        second_q <= !head_last;
      end
      if (entry_pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(alloc_i) - CountWidth'(entry_pop);

      for (int slot = 0; slot < Depth; slot++) begin
        if (fill_i && fill_slot_i == SlotWidth'(slot)) begin
          filled_q[slot] <= 1'b1;
        end else if (entry_pop && read_ptr_q == SlotWidth'(slot)) begin
          filled_q[slot] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Payload
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      mask_q[write_ptr_q] <= alloc_mask_i;
    end
    if (fill_i) begin
      data_q[fill_slot_i] <= fill_data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the assertions' disable clauses only.
  alloc_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    alloc_i |-> (count_q != CountWidth'(Depth) || entry_pop));

  pop_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) pop_i |-> sample_valid_o);

  fill_allocated_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fill_i |-> !filled_q[fill_slot_i]);

  mask_not_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    alloc_i |-> alloc_mask_i != 2'b00);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
