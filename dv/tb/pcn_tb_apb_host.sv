// =============================================================================
// pcn_tb_apb_host.sv : APB4 host running the register program
// =============================================================================

module pcn_tb_apb_host
  import pcn_pkg::*;
  import pcn_tb_pkg::*;
(
  input  logic                clk_i,
  output logic                rst_no,
  output logic                rfic_run_o,
  output logic                psel_o,
  output logic                penable_o,
  output logic                pwrite_o,
  output logic [11:0]         paddr_o,
  output logic [31:0]         pwdata_o,
  output logic [3:0]          pstrb_o,
  output logic [2:0]          pprot_o,
  input  logic                pready_i,
  input  logic [31:0]         prdata_i,
  input  logic                pslverr_i,
  input  logic                irq_i,
  input  logic [3:0]          queue_count_i,
  input  logic                packet_open_i
);

  localparam int InitialReset = 8;
  localparam int SyncStages   = 2;
  localparam int IrqPoll      = 8;
  localparam int QueueDepth   = 8;

  logic [TagWidth-1:0]    next_tag;
  logic [4:0]             irq_enable;
  logic [TimeWidth-1:0]   window_start;
  int unsigned            done_taken[NumTags];
  int unsigned            random_state;
  logic [1:0]             irq_history;

  // coverage samples
  logic [4:0]             cov_status;
  logic                   cov_pslverr;
  logic                   cov_busy;

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  covergroup cg_irq_bits;
    cp_sync_done: coverpoint cov_status[0] {bins seen = {1};}
    cp_job_done: coverpoint cov_status[1] {bins seen = {1};}
    cp_job_timeout: coverpoint cov_status[2] {bins seen = {1};}
    cp_listen_fault: coverpoint cov_status[3] {bins seen = {1};}
    cp_error: coverpoint cov_status[4] {bins seen = {1};}
  endgroup

  covergroup cg_pslverr;
    cp_pslverr: coverpoint cov_pslverr {bins seen = {1};}
  endgroup

  covergroup cg_reset;
    cp_during_job: coverpoint cov_busy {bins idle = {0}; bins during_job = {1};}
  endgroup

  cg_irq_bits cov_irq_bits = new();
  cg_pslverr  cov_pslverr_seen = new();
  cg_reset    cov_reset = new();

  // ---------------------------------------------------------------------------
  // Interrupt line history for the scoreboard
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) irq_history <= {irq_history[0], irq_i};

  function automatic logic [2:0] next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state[2:0];
  endfunction

  // ---------------------------------------------------------------------------
  // One transfer
  // ---------------------------------------------------------------------------
  // Requests change at the falling edge so that they never race the block's
  // sampling edge. Transfers are separated by one idle cycle.
  task automatic apb_access(input logic [11:0] addr, input bit write, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    @(negedge clk_i);
    psel_o    = 1'b1;
    penable_o = 1'b0;
    pwrite_o  = write;
    paddr_o   = addr;
    pwdata_o  = write ? wdata : 32'h0;
    pstrb_o   = write ? 4'hF : 4'h0;
    pprot_o   = next_random();
    @(negedge clk_i);
    penable_o = 1'b1;
    @(posedge clk_i);
    while (pready_i !== 1'b1) @(posedge clk_i);
    rdata = prdata_i;
    error = pslverr_i;
    @(negedge clk_i);
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    pstrb_o   = 4'h0;

    if (write && !error) note_write(addr, wdata);
    if (!write && !error && int'({addr[11:2], 2'b00}) == ApbIrqStatus) check_irq_line(rdata);
  endtask

  // The line may follow the status by a register stage in either direction, so
  // the level one edge before, at and after the read is accepted.
  task automatic check_irq_line(logic [31:0] status);
    bit expected;
    expected = |(status[4:0] & irq_enable);
    fork
      begin
        logic [1:0] earlier;
        earlier = irq_history;
        @(posedge clk_i);
        tb_check(earlier[0] == expected || earlier[1] == expected || irq_i == expected,
                 $sformatf("irq_o does not match IRQ_STATUS %h under IRQ_ENABLE %h", status,
                           irq_enable));
      end
    join_none
    cov_status = status[4:0];
    cov_irq_bits.sample();
  endtask

  // ---------------------------------------------------------------------------
  // Register mirror for the sink and the scoreboard
  // ---------------------------------------------------------------------------
  task automatic note_write(logic [11:0] addr, logic [31:0] data);
    tb_job_t job;
    case ({20'h0, addr[11:2], 2'b00})
      ApbIrqEnable: irq_enable = data[4:0];
      ApbJobStart:  window_start = data;
      ApbRxJob: begin
        job.tag          = next_tag;
        job.window_len   = data[15:0];
        job.mcs          = data[17:16];
        job.nsym         = data[27:18];
        job.window_start = window_start;
        if (job.window_len != 0 && job.nsym != 0 && int'(queue_count_i) < QueueDepth) begin
          job_list.push_back(job);
          next_tag++;
        end
      end
      default: ;
    endcase
  endtask

  task automatic clear_mirror();
    next_tag     = '0;
    irq_enable   = '0;
    window_start = '0;
    for (int t = 0; t < NumTags; t++) done_taken[t] = 0;
    jobs_reset();
  endtask

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------
  task automatic do_reset(int unsigned length);
    @(negedge clk_i);
    rst_no = 1'b0;
    $fdisplay(fd_reset, "%0d low", cycle);
    clear_mirror();
    repeat (length) @(negedge clk_i);
    rst_no = 1'b1;
    $fdisplay(fd_reset, "%0d high", cycle);

    // The internal reset is released at the second edge after rst_ni rises,
    // and the next operation starts right after it.
    repeat (SyncStages) @(posedge clk_i);
  endtask

  task automatic do_irq(logic [31:0] mask, longint unsigned timeout);
    longint unsigned deadline;
    logic [31:0] status;
    logic [31:0] unused;
    bit error;
    deadline = cycle + timeout;
    forever begin
      while (irq_i !== 1'b1 && cycle < deadline) @(posedge clk_i);
      if (cycle >= deadline) begin
        tb_fail($sformatf("IRQ %h timed out after %0d cycles", mask, timeout));
        return;
      end
      apb_access(ApbIrqStatus[11:0], 1'b0, 32'h0, status, error);
      tb_check(!error, "IRQ_STATUS read with PSLVERR");
      if ((status & mask) != 0) begin
        $fdisplay(fd_apb, "%0d IRQ %08h", cycle, status);
        tb_pass();
        apb_access(ApbIrqStatus[11:0], 1'b1, status & mask, unused, error);
        tb_check(!error, "IRQ_STATUS clear with PSLVERR");
        return;
      end
      repeat (IrqPoll) @(posedge clk_i);
    end
  endtask

  task automatic do_done(logic [TagWidth-1:0] tag, longint unsigned timeout);
    longint unsigned deadline;
    deadline = cycle + timeout;
    while (done_count[tag] <= done_taken[tag] && cycle < deadline) @(posedge clk_i);
    if (done_count[tag] > done_taken[tag]) begin
      done_taken[tag]++;
      tb_pass();
    end else begin
      tb_fail($sformatf("DONE %0d timed out after %0d cycles", tag, timeout));
    end
  endtask

  task automatic do_sync();
    logic [31:0] value[5];
    bit error;
    longint unsigned first_cycle;
    for (int k = 0; k < 5; k++) begin
      apb_access(12'(ApbSyncFirst + 4 * k), 1'b0, 32'h0, value[k], error);
      tb_check(!error, $sformatf("SYNC read of %03h with PSLVERR", ApbSyncFirst + 4 * k));
      if (k == 0) first_cycle = cycle;
    end
    $fdisplay(fd_apb, "%0d SYNC %08h %08h %08h %08h %08h", first_cycle, value[0], value[1],
              value[2], value[3], value[4]);
  endtask

  // ---------------------------------------------------------------------------
  // Program
  // ---------------------------------------------------------------------------
  initial begin
    int          fd;
    string       line;
    string       op;
    int          count;
    int          line_number;
    logic [31:0] arg0;
    logic [31:0] arg1;
    logic [31:0] arg2;
    logic [31:0] rdata;
    longint unsigned number;
    bit          error;
    bit          ended;

    rst_no       = 1'b1;
    rfic_run_o   = 1'b0;
    psel_o       = 1'b0;
    penable_o    = 1'b0;
    pwrite_o     = 1'b0;
    paddr_o      = '0;
    pwdata_o     = '0;
    pstrb_o      = '0;
    pprot_o      = '0;
    irq_history  = '0;
    bp_percent   = 0;
    stall_from   = 1;
    stall_until  = 0;
    clear_mirror();

    // Power-on reset falls one time unit in, well before the first rising
    // edge, so every register sees it as an event.
    #1;
    random_state = seed * 32'h9E3779B9 + 32'h1234567;
    if (random_state == 0) random_state = 1;
    rst_no = 1'b0;
    $fdisplay(fd_reset, "%0d low", cycle);
    repeat (InitialReset) @(negedge clk_i);
    rst_no = 1'b1;
    $fdisplay(fd_reset, "%0d high", cycle);
    repeat (SyncStages) @(posedge clk_i);
    rfic_run_o <= 1'b1;

    fd = $fopen({outdir, "/prog.txt"}, "r");
    if (fd == 0) begin
      tb_fail({"cannot open ", outdir, "/prog.txt"});
      program_done = 1'b1;
    end else begin
      line_number = 0;
      ended = 1'b0;
      while (!ended && $fgets(line, fd) != 0) begin
        line_number++;
        op = "";
        count = $sscanf(line, "%s", op);
        if (count < 1 || op.len() == 0 || op[0] == "#") continue;
        case (op)
          "W": begin
            count = $sscanf(line, "%s %h %h", op, arg0, arg1);
            if (count != 3) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else begin
              apb_access(arg0[11:0], 1'b1, arg1, rdata, error);
              tb_check(!error, $sformatf("W %03h %08h ended with PSLVERR", arg0, arg1));
            end
          end
          "R": begin
            count = $sscanf(line, "%s %h %h %h", op, arg0, arg1, arg2);
            if (count != 4) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else begin
              apb_access(arg0[11:0], 1'b0, 32'h0, rdata, error);
              tb_check(!error && (rdata & arg2) == arg1,
                       $sformatf("R %03h read %08h err %0d, expected %08h under mask %08h", arg0,
                                 rdata, error, arg1, arg2));
            end
          end
          "E": begin
            count = $sscanf(line, "%s %h %h %h", op, arg0, arg1, arg2);
            if (count != 4) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else begin
              apb_access(arg0[11:0], arg1[0], arg2, rdata, error);
              tb_check(error, $sformatf("E %03h write %0d completed without PSLVERR", arg0, arg1[0]));
              cov_pslverr = error;
              cov_pslverr_seen.sample();
            end
          end
          "RD": begin
            count = $sscanf(line, "%s %h", op, arg0);
            if (count != 2) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else begin
              apb_access(arg0[11:0], 1'b0, 32'h0, rdata, error);
              tb_check(!error, $sformatf("RD %03h ended with PSLVERR", arg0));
              $fdisplay(fd_apb, "%0d RD %03h %08h", cycle, arg0[11:0], rdata);
            end
          end
          "WAIT": begin
            count = $sscanf(line, "%s %d", op, number);
            if (count != 2) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else repeat (int'(number)) @(posedge clk_i);
          end
          "WAITS": begin
            count = $sscanf(line, "%s %d", op, number);
            if (count != 2) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else while (longint'(rf_strobes) < number) @(posedge clk_i);
          end
          "IRQ": begin
            count = $sscanf(line, "%s %h %d", op, arg0, number);
            if (count != 3) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else do_irq(arg0, number);
          end
          "SYNC": do_sync();
          "BP": begin
            count = $sscanf(line, "%s %d", op, number);
            if (count != 2 || number > 100)
              tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else bp_percent = int'(number);
          end
          "STALL": begin
            count = $sscanf(line, "%s %d", op, number);
            if (count != 2) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else begin
              // The window opens two edges on, which the sink reaches whichever edge
              // this operation follows.
              stall_from  = cycle + 2;
              stall_until = cycle + number + 1;
            end
          end
          "RESET": begin
            count = $sscanf(line, "%s %d", op, number);
            if (count != 2) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else begin
              cov_busy = packet_open_i || job_list.size() != 0;
              cov_reset.sample();
              do_reset(int'(number));
            end
          end
          "DONE": begin
            // DONE takes its timeout in hexadecimal, unlike IRQ.
            count = $sscanf(line, "%s %h %h", op, arg0, arg1);
            if (count != 3) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else do_done(arg0[TagWidth-1:0], longint'(arg1));
          end
          "END": ended = 1'b1;
          default: tb_fail($sformatf("prog.txt line %0d: unknown operation %s", line_number, op));
        endcase
      end
      $fclose(fd);
      if (!ended) tb_fail("prog.txt has no END");
      program_done = 1'b1;
    end
  end

endmodule
