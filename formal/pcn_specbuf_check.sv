// =============================================================================
// pcn_specbuf_check.sv : spectrum buffer slot ownership checker
// =============================================================================

module pcn_specbuf_check
  import pcn_pkg::*;
#(
  localparam int NumSlots = 2,
  localparam int ProgressWidth = BinWidth + 1,
  localparam int AddrWidth = BinWidth + 1,
  localparam int PosWidth = BinWidth + 2
) (
  input logic                                   clk_i,
  input logic                                   rst_ni,
  input logic                                   sleep_i,
  input logic                                   in_valid_i,
  input pcn_fbin_t                              in_i,
  input logic                                   in_ready_o,
  input logic [NumSlots-1:0][ProgressWidth-1:0] progress_o,
  input logic                                   release_i,
  input logic                                   release_slot_i,
  input logic                                   rd_req_valid_i,
  input pcn_spec_req_t                          rd_req_i,
  input logic                                   rd_req_ready_o,
  input logic [NumSlots-1:0]                    bank_enable,
  input logic [NumSlots-1:0]                    bank_write,
  input logic [NumSlots-1:0][BinWidth-1:0]      bank_addr,
  input logic                                   write_q,
  input logic [AddrWidth-1:0]                   write_addr_q,
  input logic [NumSlots-1:0]                    busy_q,
  input logic                                   next_slot_q,
  input logic                                   storing_q,
  input logic                                   store_slot_q
);

  localparam logic [ProgressWidth-1:0] FullProgress = ProgressWidth'(FftSize);

  // ---------------------------------------------------------------------------
  // Block and slot model
  // ---------------------------------------------------------------------------
  logic [PosWidth-1:0]                    pos_q;
  logic [NumSlots-1:0]                    held_q;
  logic                                   next_q;
  logic                                   fill_slot_q;
  logic                                   block_stored_q;
  logic [NumSlots-1:0][ProgressWidth-1:0] written_q;
  logic                                   expect_write_q;
  logic                                   expect_slot_q;
  logic                                   in_step;
  logic                                   claim;
  logic                                   storing;
  logic                                   fill_slot;

  assign in_step   = in_valid_i && in_ready_o;
  assign claim     = in_step && in_i.first && in_i.desc.kind != SYM_FLUSH;
  assign storing   = (in_step && in_i.first) ? in_i.desc.kind != SYM_FLUSH : block_stored_q;
  assign fill_slot = claim ? next_q : fill_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q          <= '0;
      held_q         <= '0;
      next_q         <= 1'b0;
      fill_slot_q    <= 1'b0;
      block_stored_q <= 1'b0;
      written_q      <= '0;
      expect_write_q <= 1'b0;
      expect_slot_q  <= 1'b0;
    end else begin
      if (in_step) begin
        pos_q <= pos_q + PosWidth'(1);
      end
      if (in_step && in_i.first) begin
        block_stored_q <= in_i.desc.kind != SYM_FLUSH;
      end else if (in_step && in_i.final_sample) begin
        block_stored_q <= 1'b0;
      end
      if (claim) begin
        next_q      <= !next_q;
        fill_slot_q <= next_q;
      end

      for (int slot = 0; slot < NumSlots; slot++) begin
        if (release_i && release_slot_i == 1'(slot)) begin
          held_q[slot]    <= 1'b0;
          written_q[slot] <= '0;
        end else begin
          if (claim && next_q == 1'(slot)) begin
            held_q[slot] <= 1'b1;
          end
          if (expect_write_q && expect_slot_q == 1'(slot)) begin
            written_q[slot] <= written_q[slot] + ProgressWidth'(1);
          end
        end
      end

      expect_write_q <= in_step && storing && in_i.ant == 2'(NumAnt - 1);
      expect_slot_q  <= fill_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbour rules
  // ---------------------------------------------------------------------------
  // Formal assumes what the FFT and the estimator guarantee, simulation
  // checks it on them.
  logic input_in_order;
  logic release_held;
  logic release_filled;

  assign input_in_order = !in_valid_i ||
      ({in_i.bin, in_i.ant} == pos_q && in_i.first == (pos_q == '0) &&
       in_i.final_sample == (pos_q == '1));
  assign release_held = !release_i || held_q[release_slot_i];
  assign release_filled = !release_i || !((block_stored_q && fill_slot_q == release_slot_i) ||
      (expect_write_q && expect_slot_q == release_slot_i));

`ifdef FORMAL
  always @* begin
    if (rst_ni) begin
      assume (input_in_order);
      assume (release_held);
      assume (release_filled);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // Slot s lives in bank s. A write takes its bank for the cycle, and a read
  // is refused exactly when it asks for the bank being written.
  logic                write_slot;
  logic [NumSlots-1:0] slot_count_ok;
  logic [BinWidth-1:0] write_bin;
  logic                read_refused;
  logic                read_taken;
  logic [NumSlots-1:0] bank_ok;

  assign write_slot   = write_addr_q[AddrWidth-1];
  assign write_bin    = BinWidth'((pos_q >> 2) - PosWidth'(1));
  assign read_refused = expect_write_q && expect_slot_q == rd_req_i.slot;
  assign read_taken   = rd_req_valid_i && rd_req_ready_o;

  always_comb begin
    for (int bank = 0; bank < NumSlots; bank++) begin
      logic bank_written;
      logic bank_read;
      bank_written  = expect_write_q && expect_slot_q == 1'(bank);
      bank_read     = read_taken && rd_req_i.slot == 1'(bank);
      bank_ok[bank] = bank_write[bank] == bank_written &&
          bank_enable[bank] == (bank_written || bank_read) &&
          (!bank_written || bank_addr[bank] == write_bin) &&
          (!bank_read || (!bank_written && bank_addr[bank] == rd_req_i.bin));
    end
  end

  // ---------------------------------------------------------------------------
  // Immediate assertions
  // ---------------------------------------------------------------------------
  // A slot holds the bins of its block written so far, the last one possibly
  // still on its way to the memory.
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      logic [ProgressWidth-1:0] landed;
      landed = written_q[slot] + ProgressWidth'(expect_write_q && expect_slot_q == 1'(slot));
      if (!held_q[slot]) begin
        slot_count_ok[slot] = landed == '0;
      end else if (block_stored_q && fill_slot_q == 1'(slot)) begin
        slot_count_ok[slot] = landed == ProgressWidth'(pos_q >> 2);
      end else begin
        slot_count_ok[slot] = landed == FullProgress;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
`ifndef FORMAL
      spec_input_order : assert (input_in_order);
      spec_release_held : assert (release_held);
      spec_release_filled : assert (release_filled);
`endif
      spec_claim_free : assert (!claim || !held_q[next_q]);
      spec_write_expected : assert (write_q == expect_write_q);
      spec_write_owner : assert (!write_q || (write_slot == expect_slot_q && held_q[write_slot]));
      spec_write_room : assert (!write_q || written_q[write_slot] < FullProgress);
      spec_progress0 : assert (progress_o[0] == written_q[0]);
      spec_progress1 : assert (progress_o[1] == written_q[1]);
      spec_ready_rule : assert (in_ready_o == (!sleep_i &&
          !(in_i.first && in_i.desc.kind != SYM_FLUSH && held_q[next_q])));
      spec_read_ready : assert (!rd_req_valid_i || rd_req_ready_o == (!sleep_i && !read_refused));
      spec_bank0 : assert (bank_ok[0]);
      spec_bank1 : assert (bank_ok[1]);

      // induction strengthening
      spec_busy : assert (busy_q == held_q);
      spec_next : assert (next_slot_q == next_q);
      spec_storing : assert (storing_q == block_stored_q);
      spec_store_slot : assert (!block_stored_q || (store_slot_q == fill_slot_q && held_q[fill_slot_q]));
      spec_block_open : assert (!block_stored_q || (pos_q != '0 && next_q != fill_slot_q));
      spec_write_phase : assert (!expect_write_q || pos_q[1:0] == 2'd0);
      spec_fill_count0 : assert (slot_count_ok[0]);
      spec_fill_count1 : assert (slot_count_ok[1]);
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (write_q && written_q[0] == ProgressWidth'(3));
      cover (in_step && in_i.first && in_i.desc.kind == SYM_FLUSH);
      cover (write_q && read_taken);
      cover (rd_req_valid_i && !rd_req_ready_o && !sleep_i);
    end
  end
`else

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_spec_release_held : assert property (release_i |-> held_q[release_slot_i])
  else $error("slot %0d released twice or never taken", release_slot_i);

  a_spec_claim_free : assert property (claim |-> !held_q[next_q])
  else $error("slot %0d taken while held", next_q);

  a_spec_write_owner : assert property (write_q |-> held_q[write_slot] &&
      write_slot == expect_slot_q && written_q[write_slot] < FullProgress)
  else $error("write into slot %0d, which its block does not own", write_slot);

  a_spec_write_expected : assert property (in_step && storing && in_i.ant == 2'(NumAnt - 1)
      |=> write_q)
  else $error("completed bin was not written");

  a_spec_no_stray_write : assert property (write_q |-> $past(in_step && storing &&
      in_i.ant == 2'(NumAnt - 1)))
  else $error("write without a completed bin");

  a_spec_progress : assert property (progress_o[0] == written_q[0] &&
      progress_o[1] == written_q[1])
  else $error("progress does not match the bins written");

  a_spec_ready : assert property (!sleep_i && !(in_i.first && in_i.desc.kind != SYM_FLUSH &&
      held_q[next_q]) |-> in_ready_o)
  else $error("block refused with its slot free");

  a_spec_ready_hold : assert property (in_i.first && in_i.desc.kind != SYM_FLUSH &&
      held_q[next_q] |-> !in_ready_o)
  else $error("block accepted into a held slot");

  a_spec_read_ready : assert property (rd_req_valid_i |-> rd_req_ready_o == (!sleep_i &&
      !read_refused))
  else $error("read of slot %0d refused or taken against the write of slot %0d", rd_req_i.slot,
      expect_slot_q);

  a_spec_banks : assert property (bank_ok[0] && bank_ok[1])
  else $error("bank access does not match the write and the read taken");
`endif

endmodule
