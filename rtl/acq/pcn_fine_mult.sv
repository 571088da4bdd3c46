// =============================================================================
// pcn_fine_mult.sv : wide multiplier split into registered partial products
// =============================================================================

module pcn_fine_mult #(
    parameter  int WidthA  = 41,
    parameter  int WidthB  = 41,
    parameter  int Parts   = 2,
    parameter  bit Signed  = 1'b1,
    localparam int WidthP  = WidthA + WidthB,
    // verilator lint_off UNUSEDPARAM
    // Read by the users to align their side data.
    localparam int Latency = 3
    // verilator lint_on UNUSEDPARAM
) (
    input  logic              clk_i,
    input  logic [WidthA-1:0] a_i,
    input  logic [WidthB-1:0] b_i,
    output logic [WidthP-1:0] p_o
);

  // ---------------------------------------------------------------------------
  // Chunks
  // ---------------------------------------------------------------------------
  localparam int ChunkA = (WidthA + Parts - 1) / Parts;
  localparam int ChunkB = (WidthB + Parts - 1) / Parts;
  localparam int ExtA = ChunkA * Parts;
  localparam int ExtB = ChunkB * Parts;
  localparam int PartialW = ChunkA + ChunkB + 2;
  localparam int RowW = PartialW + ExtB;
  localparam int SumW = ExtA + ExtB + 2;

  typedef logic signed [ChunkA:0] chunk_a_t;
  typedef logic signed [ChunkB:0] chunk_b_t;
  typedef logic signed [PartialW-1:0] partial_t;
  typedef logic signed [RowW-1:0] row_t;
  typedef logic signed [SumW-1:0] sum_t;

  logic [ExtA-1:0] a_ext;
  logic [ExtB-1:0] b_ext;

  if (Signed) begin : g_signed
    assign a_ext = ExtA'($signed(a_i));
    assign b_ext = ExtB'($signed(b_i));
  end else begin : g_unsigned
    assign a_ext = ExtA'(a_i);
    assign b_ext = ExtB'(b_i);
  end

  // Only the top chunk of a signed operand carries the sign
  function automatic chunk_a_t chunk_a(int index);
    if (Signed && index == Parts - 1) begin
      return chunk_a_t'($signed(a_ext[index*ChunkA+:ChunkA]));
    end
    return chunk_a_t'({1'b0, a_ext[index*ChunkA+:ChunkA]});
  endfunction

  function automatic chunk_b_t chunk_b(int index);
    if (Signed && index == Parts - 1) begin
      return chunk_b_t'($signed(b_ext[index*ChunkB+:ChunkB]));
    end
    return chunk_b_t'({1'b0, b_ext[index*ChunkB+:ChunkB]});
  endfunction

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  partial_t partial_q[Parts][Parts];

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Parts; i++) begin
      for (int j = 0; j < Parts; j++) begin
        partial_q[i][j] <= PartialW'(chunk_a(i)) * PartialW'(chunk_b(j));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row sums
  // ---------------------------------------------------------------------------
  row_t row_q[Parts];

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Parts; i++) begin
      row_t row;
      row = '0;
      for (int j = 0; j < Parts; j++) begin
        row = row + (row_t'(partial_q[i][j]) <<< (j * ChunkB));
      end
      row_q[i] <= row;
    end
  end

  // ---------------------------------------------------------------------------
  // Total
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    sum_t total;
    total = '0;
    for (int i = 0; i < Parts; i++) begin
      total = total + (sum_t'(row_q[i]) <<< (i * ChunkA));
    end
    p_o <= WidthP'(total);
  end

endmodule
