// =============================================================================
// pcn_specbuf.sv : two-slot spectrum buffer of four antennas
// =============================================================================

module pcn_specbuf
  import pcn_pkg::*;
#(
    parameter type req_t = pcn_spec_req_t,
    parameter type rsp_t = pcn_spec_rsp_t,
    localparam int NumSlots = 2,
    localparam int ProgressWidth = BinWidth + 1
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            sleep_i,
    input  logic                                            in_valid_i,
    input  pcn_fbin_t                                       in_i,
    output logic                                            in_ready_o,
    output logic                                            sym_valid_o,
    output pcn_spec_sym_t                                   sym_o,
    input  logic                                            sym_ready_i,
    output logic          [NumSlots-1:0][ProgressWidth-1:0] progress_o,
    input  logic                                            rd_req_valid_i,
    input  req_t                                            rd_req_i,
    output logic                                            rd_req_ready_o,
    output logic                                            rd_rsp_valid_o,
    output rsp_t                                            rd_rsp_o,
    input  logic                                            release_i,
    input  logic                                            release_slot_i
);

  localparam int AddrWidth = BinWidth + 1;
  localparam int WordWidth = $bits(pcn_iq_vec_t);
  localparam int PosWidth = BinWidth + 2;
  localparam logic [PosWidth-1:0] LastPos = '1;
  localparam logic [1:0] LastAnt = 2'(NumAnt - 1);
  localparam logic [ProgressWidth-1:0] FullProgress = ProgressWidth'(FftSize);

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  // A stored block takes the next slot when its first bin arrives and waits
  // there while that slot is still held. Flush blocks pass without a slot.
  logic [NumSlots-1:0] busy_q;
  logic                next_slot_q;
  logic                storing_q;
  logic                store_slot_q;
  logic                in_step;
  logic                block_start;
  logic                stored_kind;
  logic                store_start;

  assign stored_kind = in_i.desc.kind != SYM_FLUSH;
  assign in_ready_o  = !sleep_i && !(in_i.first && stored_kind && busy_q[next_slot_q]);
  assign in_step     = in_valid_i && in_ready_o;
  assign block_start = in_step && in_i.first;
  assign store_start = block_start && stored_kind;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      next_slot_q  <= 1'b0;
      storing_q    <= 1'b0;
      store_slot_q <= 1'b0;
    end else begin
      if (release_i) begin
        busy_q[release_slot_i] <= 1'b0;
      end
      if (store_start) begin
        busy_q[next_slot_q] <= 1'b1;
        store_slot_q        <= next_slot_q;
        next_slot_q         <= !next_slot_q;
      end

      if (block_start) begin
        storing_q <= stored_kind;
      end else if (in_step && in_i.final_sample) begin
        storing_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Antenna collection
  // ---------------------------------------------------------------------------
  // Antennas 0 to 2 wait in registers, antenna 3 completes the word, which is
  // written in the next cycle. Reads of that slot are held off in that cycle.
  logic                          storing;
  logic                          store_slot;
  pcn_iq_t       [   NumAnt-2:0] hold_q;
  logic                          write_q;
  logic          [AddrWidth-1:0] write_addr_q;
  logic          [WordWidth-1:0] write_word_q;
  logic                          write_first_q;
  pcn_sym_desc_t                 block_desc_q;

  assign storing    = block_start ? stored_kind : storing_q;
  assign store_slot = store_start ? next_slot_q : store_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= in_step && storing && in_i.ant == LastAnt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_step && storing) begin
      if (in_i.ant == LastAnt) begin
        write_addr_q  <= {store_slot, in_i.bin};
        write_word_q  <= {in_i.data, hold_q[2], hold_q[1], hold_q[0]};
        write_first_q <= in_i.bin == '0;
      end else begin
        hold_q[in_i.ant] <= in_i.data;
      end
    end
    if (store_start) begin
      block_desc_q <= in_i.desc;
    end
  end

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  logic write_slot;

  assign write_slot = write_addr_q[AddrWidth-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      progress_o <= '0;
    end else begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (release_i && release_slot_i == 1'(slot)) begin
          progress_o[slot] <= '0;
        end else if (write_q && write_slot == 1'(slot)) begin
          progress_o[slot] <= progress_o[slot] + ProgressWidth'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol announcements
  // ---------------------------------------------------------------------------
  // Two entries, one per slot, so an announcement is never refused.
  pcn_spec_sym_t       sym_q        [NumSlots];
  logic                sym_wr_q;
  logic                sym_rd_q;
  logic          [1:0] sym_count_q;
  logic                sym_push;
  logic                sym_pop;
  pcn_spec_sym_t       announcement;

  assign sym_push          = write_q && write_first_q;
  assign sym_pop           = sym_valid_o && sym_ready_i;
  assign sym_valid_o       = sym_count_q != '0;
  assign sym_o             = sym_q[sym_rd_q];
  assign announcement.slot = write_slot;
  assign announcement.desc = block_desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_wr_q    <= 1'b0;
      sym_rd_q    <= 1'b0;
      sym_count_q <= '0;
    end else begin
      if (sym_push) begin
        sym_wr_q <= !sym_wr_q;
      end
      if (sym_pop) begin
        sym_rd_q <= !sym_rd_q;
      end
      sym_count_q <= sym_count_q + 2'(sym_push) - 2'(sym_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sym_push) begin
      sym_q[sym_wr_q] <= announcement;
    end
  end

  // ---------------------------------------------------------------------------
  // Memory, one bank per slot
  // ---------------------------------------------------------------------------
  // A read is refused only while its own bank takes a write, so the training
  // slot is read at full rate while the next symbol fills the other bank.
  logic                               read_accept;
  logic                               read_blocked;
  logic                               read_bank_q;
  logic                               read_q;
  logic [NumSlots-1:0]                bank_enable;
  logic [NumSlots-1:0]                bank_write;
  logic [NumSlots-1:0][ BinWidth-1:0] bank_addr;
  logic [NumSlots-1:0][WordWidth-1:0] bank_rdata;

  assign read_blocked   = write_q && write_slot == rd_req_i.slot;
  assign rd_req_ready_o = !sleep_i && !read_blocked;
  assign read_accept    = rd_req_valid_i && rd_req_ready_o;

  for (genvar bank = 0; bank < NumSlots; bank++) begin : g_bank
    assign bank_write[bank]  = write_q && write_slot == 1'(bank);
    assign bank_enable[bank] = bank_write[bank] || (read_accept && rd_req_i.slot == 1'(bank));
    assign bank_addr[bank]   = bank_write[bank] ? write_addr_q[BinWidth-1:0] : rd_req_i.bin;

    pcn_ram_sp #(
        .Depth(FftSize),
        .Width(WordWidth)
    ) u_ram (
        .clk_i   (clk_i),
        .sleep_i (sleep_i),
        .enable_i(bank_enable[bank]),
        .write_i (bank_write[bank]),
        .addr_i  (bank_addr[bank]),
        .wdata_i (write_word_q),
        .rdata_o (bank_rdata[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Read response, two cycles after the request
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q         <= 1'b0;
      rd_rsp_valid_o <= 1'b0;
    end else begin
      read_q         <= read_accept;
      rd_rsp_valid_o <= read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_accept) begin
      read_bank_q <= rd_req_i.slot;
    end
    if (read_q) begin
      rd_rsp_o.y <= bank_rdata[read_bank_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the assertions' disable clauses only
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [PosWidth-1:0] in_pos_q;
  logic [PosWidth-1:0] in_pos;
  logic                read_slot;
  logic                read_written;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pos_q <= '0;
    end else if (in_step) begin
      in_pos_q <= in_pos_q + PosWidth'(1);
    end
  end

  assign in_pos       = {in_i.bin, in_i.ant};
  assign read_slot    = rd_req_i.slot;
  assign read_written = busy_q[read_slot] && ProgressWidth'(rd_req_i.bin) < progress_o[read_slot];

  assert property (in_step |-> in_pos == in_pos_q && in_i.first == (in_pos_q == '0) &&
                   in_i.final_sample == (in_pos_q == LastPos))
  else $error("spectrum input out of bin order");

  assert property (read_accept |-> read_written)
  else $error("read of slot %0d bin %0d before it was written", read_slot, rd_req_i.bin);

  assert property (release_i |-> busy_q[release_slot_i])
  else $error("release of a free slot");

  assert property (storing_q |-> busy_q[store_slot_q])
  else $error("storing into a free slot");

  assert property (release_i |-> !(storing_q && store_slot_q == release_slot_i))
  else $error("release of the slot being written");

  assert property (sym_push |-> sym_count_q < 2'(NumSlots) || sym_pop)
  else $error("announcement queue overflow");

  assert property (sym_valid_o && !sym_ready_i |=> sym_valid_o && $stable(sym_o))
  else $error("announcement changed while stalled");

  assert property (in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i))
  else $error("input payload changed while stalled");

  assert property (progress_o[0] <= FullProgress && progress_o[1] <= FullProgress)
  else $error("progress beyond the last bin");

  assert property ((write_q || read_accept) |-> !sleep_i)
  else $error("memory access while asleep");

  assert property (!(bank_write[0] && bank_write[1]))
  else $error("write into both banks");

  assert property (read_accept |-> !bank_write[rd_req_i.slot])
  else $error("read and write in bank %0d", rd_req_i.slot);
`endif

endmodule
