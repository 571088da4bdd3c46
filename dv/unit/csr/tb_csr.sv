// =============================================================================
// tb_csr.sv : register file testbench against a register model
// =============================================================================

module tb_csr;
  import pcn_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int Watchdog = 200_000;
  localparam int RandomAccesses = 6_000;
  localparam int NumCounters = 6;
  localparam int CpWeightMax = 16;

  // ---------------------------------------------------------------------------
  // Clock, reset and score
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= Watchdog) begin
      $error("watchdog expired");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Register table
  // ---------------------------------------------------------------------------
  typedef enum int {
    KIND_RO,
    KIND_RW,
    KIND_W1C
  } kind_e;

  typedef struct {
    kind_e       kind;
    logic [31:0] mask;
    logic [31:0] reset;
  } reg_info_t;

  reg_info_t regs   [int];
  int        offsets[$];

  function automatic void add_reg(int offset, kind_e kind);
    reg_info_t info;
    info.kind = kind;
    info.mask = '0;
    info.reset = '0;
    regs[offset] = info;
    offsets.push_back(offset);
  endfunction

  function automatic void add_field(int offset, int msb, int lsb, logic [31:0] reset);
    for (int i = lsb; i <= msb; i++) begin
      regs[offset].mask[i] = 1'b1;
    end
    regs[offset].reset |= reset << lsb;
  endfunction

  function automatic void build_table();
    add_reg('h000, KIND_RO);
    add_reg('h004, KIND_RW);
    add_field('h004, 0, 0, 0);
    add_reg('h008, KIND_RW);
    add_field('h008, 3, 0, 'hF);
    add_field('h008, 5, 4, 0);
    add_field('h008, 6, 6, 0);
    add_field('h008, 14, 8, 64);
    add_field('h008, 25, 16, 16);
    add_reg('h00C, KIND_RW);
    add_field('h00C, 31, 0, 0);
    add_reg('h010, KIND_RW);
    add_field('h010, 15, 0, 0);
    add_field('h010, 17, 16, 0);
    add_field('h010, 27, 18, 0);
    add_reg('h014, KIND_RO);
    add_reg('h018, KIND_W1C);
    add_field('h018, 4, 0, 0);
    add_reg('h01C, KIND_RW);
    add_field('h01C, 4, 0, 0);
    add_reg('h020, KIND_W1C);
    add_field('h020, 5, 0, 0);
    add_reg('h024, KIND_RO);
    add_reg('h028, KIND_RO);
    add_reg('h02C, KIND_RO);
    add_reg('h030, KIND_RO);
    add_reg('h040, KIND_RO);
    add_reg('h044, KIND_RO);
    add_reg('h048, KIND_RO);
    add_reg('h04C, KIND_RO);
    add_reg('h050, KIND_RO);
    add_reg('h054, KIND_RO);
    add_reg('h05C, KIND_RO);
    add_reg('h080, KIND_RW);
    add_field('h080, 15, 0, 'h8000);
    add_field('h080, 23, 16, 32);
    add_reg('h084, KIND_RW);
    add_field('h084, 15, 0, 'h4000);
    add_field('h084, 19, 16, 4);
    add_field('h084, 29, 20, 16);
    add_reg('h088, KIND_RW);
    add_field('h088, 0, 0, 1);
    add_field('h088, 1, 1, 0);
    add_field('h088, 14, 8, 64);
    add_field('h088, 23, 16, 144);
    add_field('h088, 27, 24, 8);
    add_field('h088, 31, 28, 2);
    add_reg('h08C, KIND_RW);
    add_field('h08C, 6, 0, 0);
    add_field('h08C, 14, 8, 127);
    add_field('h08C, 23, 16, 16);
    add_field('h08C, 27, 24, 4);
    add_reg('h090, KIND_RW);
    add_field('h090, 7, 0, 48);
    add_field('h090, 15, 8, 32);
    add_reg('h094, KIND_RW);
    add_field('h094, 7, 0, 8);
    add_field('h094, 11, 8, 1);
    add_field('h094, 15, 12, 2);
    add_field('h094, 23, 16, 64);
    add_reg('h098, KIND_RW);
    add_field('h098, 3, 0, 8);
    add_field('h098, 11, 8, 4);
    add_reg('h09C, KIND_RW);
    add_field('h09C, 4, 0, 16);
    add_field('h09C, 15, 8, 80);
    add_field('h09C, 17, 16, 2);
    add_field('h09C, 23, 20, 0);
    for (int a = 0; a < 4; a++) begin
      add_reg('h0A0 + 4 * a, KIND_RW);
      add_field('h0A0 + 4 * a, 15, 0, 'h4000);
      add_field('h0A0 + 4 * a, 31, 16, 0);
    end
    for (int c = 0; c < NumCounters; c++) begin
      add_reg('h0C0 + 4 * c, KIND_RO);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic             [11:0] paddr;
  logic             [31:0] pwdata;
  logic             [ 3:0] pstrb;
  logic             [ 2:0] pprot;
  logic                    pready;
  logic             [31:0] prdata;
  logic                    pslverr;
  pcn_cfg_t                cfg;
  logic                    arm;
  logic                    job_push;
  pcn_job_t                job;
  logic                    status_valid;
  pcn_sync_status_t        status;
  pcn_gain_status_t        gain_status;
  pcn_events_t             events;
  pcn_live_status_t        live;
  logic                    irq;

  pcn_csr u_csr (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .psel_i        (psel),
    .penable_i     (penable),
    .pwrite_i      (pwrite),
    .paddr_i       (paddr),
    .pwdata_i      (pwdata),
    .pstrb_i       (pstrb),
    .pprot_i       (pprot),
    .pready_o      (pready),
    .prdata_o      (prdata),
    .pslverr_o     (pslverr),
    .cfg_o         (cfg),
    .arm_o         (arm),
    .job_push_o    (job_push),
    .job_o         (job),
    .status_valid_i(status_valid),
    .status_i      (status),
    .gain_status_i (gain_status),
    .events_i      (events),
    .live_i        (live),
    .irq_o         (irq)
  );

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------
  logic             [31:0] model_rw        [int];
  logic                    model_ready;
  logic             [ 4:0] model_irq;
  logic             [ 5:0] model_err;
  logic             [31:0] model_count     [NumCounters];
  pcn_sync_status_t        model_published;
  pcn_sync_status_t        model_snapshot;
  pcn_gain_status_t        model_published_gain;
  pcn_gain_status_t        model_snapshot_gain;
  logic                    model_pending;
  logic                    model_push;

  function automatic void model_reset();
    foreach (offsets[i]) begin
      if (regs[offsets[i]].kind == KIND_RW) begin
        model_rw[offsets[i]] = regs[offsets[i]].reset;
      end
    end
    model_ready          = 1'b0;
    model_irq            = '0;
    model_err            = '0;
    model_published      = '0;
    model_snapshot       = '0;
    model_published_gain = '0;
    model_snapshot_gain  = '0;
    model_pending        = 1'b0;
    model_push           = 1'b0;
    for (int c = 0; c < NumCounters; c++) begin
      model_count[c] = '0;
    end
  endfunction

  function automatic logic [31:0] gain_word(logic [2:0] tag, pcn_gain_status_t value);
    logic [31:0] word;
    word        = '0;
    word[4:0]   = 5'(value.steps);
    word[8]     = value.log_full;
    word[31:29] = tag;
    return word;
  endfunction

  function automatic logic [31:0] model_read(int offset);
    logic [31:0] value;
    value = '0;
    if (regs.exists(offset) && regs[offset].kind == KIND_RW) begin
      return model_rw[offset];
    end
    case (offset)
      'h000: value = 32'h5043_4E01;
      'h014: begin
        value[3:0]   = live.queue_count;
        value[6:4]   = live.next_tag;
        value[10:8]  = live.acq_state;
        value[13:12] = live.rx_state;
        value[18:16] = live.acq_tag;
        value[22:20] = live.rx_tag;
        value[25:24] = live.listen_ant;
        value[28]    = model_pending;
      end
      'h018: value[4:0] = model_irq;
      'h020: value[5:0] = model_err;
      'h024: value = live.sample_count;
      'h028: begin
        value[6:0]  = live.gain;
        value[13:8] = live.step_db;
      end
      'h02C: value = live.step_index;
      'h030: value = {28'd0, live.done_lost, live.done_tag};
      'h040: value = model_published.timing_index;
      'h044:
      value = {
        model_snapshot.tag,
        1'b0,
        model_snapshot.eps_int_valid,
        model_snapshot.eps_int,
        model_snapshot.eps_frac
      };
      'h048:
      value = {
        2'd0, 10'(model_snapshot.start_sc), model_snapshot.burst_mask, model_snapshot.metric_peak
      };
      'h04C: value = {model_snapshot.power[1], model_snapshot.power[0]};
      'h050: value = {model_snapshot.power[3], model_snapshot.power[2]};
      'h054:
      value = {
        model_snapshot.tag, 4'd0, model_snapshot.cp_used, 6'd0, model_snapshot.eps_applied
      };
      'h05C: value = gain_word(model_snapshot.tag, model_snapshot_gain);
      default: begin
        if (offset >= 'h0C0 && offset < 'h0C0 + 4 * NumCounters) begin
          value = model_count[(offset-'h0C0)/4];
        end
      end
    endcase
    return value;
  endfunction

  function automatic pcn_cfg_t model_cfg();
    pcn_cfg_t value;
    logic [31:0] word;
    value                  = '0;
    word                   = model_rw['h008];
    value.ant_mask         = word[3:0];
    value.listen_ant       = word[5:4];
    value.failover_en      = word[6];
    value.search_win       = word[14:8];
    value.ifo_range        = word[25:16];
    word                   = model_rw['h080];
    value.listen_thresh    = word[15:0];
    value.holdoff          = word[23:16];
    word                   = model_rw['h084];
    value.fine_thresh      = word[15:0];
    value.dead_shift       = word[19:16];
    value.sat_clip_limit   = word[29:20];
    word                   = model_rw['h098];
    value.fine_contrast    = word[3:0];
    value.ifo_charge       = word[11:8];
    word                   = model_rw['h088];
    value.agc_en           = word[0];
    value.dc_scaled        = word[1];
    value.agc_init_gain    = word[14:8];
    value.agc_target       = word[23:16];
    value.agc_max_step     = word[27:24];
    value.agc_deadband     = word[31:28];
    word                   = model_rw['h08C];
    value.agc_min_gain     = word[6:0];
    value.agc_max_gain     = word[14:8];
    value.agc_settle       = word[23:16];
    value.agc_latency      = word[27:24];
    word                   = model_rw['h090];
    value.fault_floor      = word[7:0];
    value.fault_clip_limit = word[15:8];
    for (int a = 0; a < 4; a++) begin
      word = model_rw['h0A0+4*a];
      value.iq_corr[a].gain = word[15:0];
      value.iq_corr[a].phase = word[31:16];
    end
    word                = model_rw['h094];
    value.backoff       = word[7:0];
    value.loop_kp_shift = word[11:8];
    value.loop_ki_shift = word[15:12];
    value.llr_scale     = word[23:16];
    word                = model_rw['h09C];
    value.cp_weight     = word[4:0];
    value.cp_limit      = word[15:8];
    value.run_leak      = word[17:16];
    value.pred_weight   = word[23:20];
    return value;
  endfunction

  // A TRACK_CFG write that would leave CP_WEIGHT above 16 is refused whole
  function automatic bit write_refused(int offset, logic [31:0] previous, logic [31:0] data,
                                       logic [3:0] strobe);
    logic [31:0] merged;
    if (offset != 'h09C) return 1'b0;
    merged = previous;
    for (int b = 0; b < 4; b++) begin
      if (strobe[b]) merged[b*8+:8] = data[b*8+:8];
    end
    return int'(merged[4:0]) > CpWeightMax;
  endfunction

  function automatic pcn_job_t model_job();
    pcn_job_t value;
    value              = '0;
    value.window_start = model_rw['h00C];
    value.window_len   = model_rw['h010][15:0];
    value.mcs          = pcn_mcs_e'(model_rw['h010][17:16]);
    value.nsym         = model_rw['h010][27:18];
    return value;
  endfunction

  // Compare every output in every cycle, then advance the model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      int          offset;
      bit          access;
      bit          mapped;
      bit          read_only;
      bit          refused;
      logic [31:0] expected_rdata;
      logic [31:0] strobe_mask;
      logic [ 4:0] irq_set;
      logic [ 5:0] err_set;
      logic [ 5:0] count_inc;
      bit          consume;
      bit          clear_counts;
      bit          push_next;

      // Transfers are accepted from the first cycle after reset release
      model_ready = 1'b1;
      offset    = int'({paddr[11:2], 2'b00});
      access    = psel && penable && model_ready;
      mapped    = regs.exists(offset);
      read_only = mapped && regs[offset].kind == KIND_RO;
      refused   = access && pwrite && mapped &&
                  write_refused(offset, model_rw[offset], pwdata, pstrb);
      expected_rdata = (access && !pwrite && mapped) ? model_read(offset) : '0;
      for (int b = 0; b < 4; b++) begin
        strobe_mask[b*8+:8] = {8{pstrb[b]}};
      end

      check(pready === model_ready, $sformatf("pready %b, expected %b", pready, model_ready));
      check(prdata === expected_rdata &&
              pslverr === (access && (!mapped || (pwrite && read_only) || refused)),
            $sformatf(
            "offset %h write %b: prdata %h pslverr %b, expected %h",
            offset,
            pwrite,
            prdata,
            pslverr,
            expected_rdata
            ));
      check(irq === |(model_irq & model_rw['h01C][4:0]), "irq");
      check(cfg === model_cfg() && arm === model_rw['h004][0], "configuration outputs");
      check(job_push === model_push && (!model_push || job === model_job()), "job push");

      // Writes
      consume = access && !pwrite && offset == 'h040;
      clear_counts = 1'b0;
      push_next = 1'b0;
      irq_set = {
        |{events.queue_full, events.bad_job, events.overrun, events.all_excluded,
                         events.fft_sat, status_valid && model_pending && !consume},
        events.listen_ant_fault,
        events.job_timeout,
        events.job_done,
        events.sync_done
      };
      err_set = {
        events.fft_sat,
        events.all_excluded,
        status_valid && model_pending && !consume,
        events.overrun,
        events.bad_job,
        events.queue_full
      };
      count_inc = {
        events.burst_excluded,
        events.fft_sat,
        events.lost_symbol,
        events.job_timeout,
        events.job_done,
        events.false_alarm
      };

      if (access && pwrite && mapped && !read_only && !refused) begin
        case (regs[offset].kind)
          KIND_RW: begin
            model_rw[offset] = ((model_rw[offset] & ~strobe_mask) | (pwdata & strobe_mask)) &
                regs[offset].mask;
            if (offset == 'h004 && pstrb[0] && pwdata[1]) clear_counts = 1'b1;
            if (offset == 'h010) push_next = 1'b1;
          end
          default: begin
            if (offset == 'h018) model_irq &= ~(pwdata[4:0] & strobe_mask[4:0]);
            if (offset == 'h020) model_err &= ~(pwdata[5:0] & strobe_mask[5:0]);
          end
        endcase
      end
      model_irq |= irq_set;
      model_err |= err_set;

      for (int c = 0; c < NumCounters; c++) begin
        if (clear_counts) begin
          model_count[c] = '0;
        end else if (count_inc[c] && model_count[c] != 32'hFFFF_FFFF) begin
          model_count[c]++;
        end
      end

      if (consume) begin
        model_snapshot      = model_published;
        model_snapshot_gain = model_published_gain;
        model_pending       = 1'b0;
      end
      if (status_valid) begin
        model_published      = status;
        model_published_gain = gain_status;
        model_pending        = 1'b1;
      end

      model_push  = push_next;
      model_ready = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  pcn_events_t      background_events;
  pcn_events_t      directed_events;
  logic             background_status_valid;
  logic             directed_status_valid;
  pcn_sync_status_t background_status;
  pcn_sync_status_t directed_status;
  pcn_gain_status_t background_gain;
  pcn_gain_status_t directed_gain;
  bit               background_on;

  assign events       = background_events | directed_events;
  assign status_valid = background_status_valid || directed_status_valid;
  assign status       = directed_status_valid ? directed_status : background_status;
  assign gain_status  = directed_status_valid ? directed_gain : background_gain;

  function automatic pcn_sync_status_t random_status();
    pcn_sync_status_t value;
    value.tag           = 3'($urandom);
    value.timing_index  = $urandom;
    value.eps_frac      = 16'($urandom);
    value.eps_applied   = 18'($urandom);
    value.cp_used       = 1'($urandom);
    value.eps_int       = 11'($urandom);
    value.eps_int_valid = 1'($urandom);
    value.start_sc      = 11'($signed(10'($urandom)));
    value.metric_peak   = 16'($urandom);
    value.burst_mask    = 4'($urandom);
    for (int a = 0; a < 4; a++) begin
      value.power[a] = 16'($urandom);
    end
    return value;
  endfunction

  function automatic pcn_gain_status_t random_gain();
    pcn_gain_status_t value;
    value.steps    = LogCountWidth'($urandom_range(0, GainLogDepth));
    value.log_full = 1'($urandom);
    return value;
  endfunction

  function automatic pcn_live_status_t random_live();
    pcn_live_status_t value;
    value              = '0;
    value.queue_count  = 4'($urandom_range(0, 8));
    value.acq_state    = pcn_acq_state_e'($urandom_range(0, 4));
    value.rx_state     = pcn_rx_state_e'($urandom_range(0, 2));
    value.acq_tag      = 3'($urandom);
    value.rx_tag       = 3'($urandom);
    value.listen_ant   = 2'($urandom);
    value.gain         = 7'($urandom);
    value.sample_count = $urandom;
    value.step_index   = $urandom;
    value.step_db      = 6'($urandom);
    value.done_tag     = 3'($urandom);
    value.done_lost    = 1'($urandom);
    value.next_tag     = 3'($urandom);
    return value;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      background_events       <= '0;
      background_status_valid <= 1'b0;
      background_status       <= '0;
      background_gain         <= '0;
    end else if (background_on) begin
      pcn_events_t value;
      value = '0;
      for (int i = 0; i < $bits(pcn_events_t); i++) begin
        value[i] = $urandom_range(0, 99) < 4;
      end
      background_events       <= value;
      background_status_valid <= $urandom_range(0, 99) < 3;
      background_status       <= random_status();
      background_gain         <= random_gain();
    end else begin
      background_events       <= '0;
      background_status_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // APB transfer
  // ---------------------------------------------------------------------------
  task automatic apb(input bit write, input int offset, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output bit error,
                     input pcn_events_t access_events = '0, input bit publish = 1'b0,
                     input pcn_sync_status_t publish_status = '0,
                     input pcn_gain_status_t publish_gain = '0);
    // Drive from the falling edge so that the idle values left by the task
    // before never meet these in one time step
    @(negedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= 12'(offset) | 12'($urandom_range(0, 3));
    pwdata  <= data;
    pstrb   <= strobe;
    pprot   <= 3'($urandom);
    @(posedge clk);
    penable               <= 1'b1;
    directed_events       <= access_events;
    directed_status_valid <= publish;
    directed_status       <= publish_status;
    directed_gain         <= publish_gain;
    @(posedge clk);
    while (!pready) @(posedge clk);
    rdata = prdata;
    error = pslverr;
    psel                  <= 1'b0;
    penable               <= 1'b0;
    directed_events       <= '0;
    directed_status_valid <= 1'b0;
  endtask

  task automatic write_reg(int offset, logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    apb(1'b1, offset, data, 4'hF, rdata, error);
  endtask

  task automatic read_expect(int offset, logic [31:0] expected, string what);
    logic [31:0] rdata;
    bit error;
    apb(1'b0, offset, '0, 4'h0, rdata, error);
    check(rdata === expected && !error, $sformatf("%s: read %h, expected %h", what, rdata, expected
          ));
  endtask

  task automatic pulse(pcn_events_t value);
    @(negedge clk);
    directed_events <= value;
    @(posedge clk);
    directed_events <= '0;
  endtask

  task automatic publish(pcn_sync_status_t value, pcn_gain_status_t gain = '0);
    @(negedge clk);
    directed_status_valid <= 1'b1;
    directed_status       <= value;
    directed_gain         <= gain;
    @(posedge clk);
    directed_status_valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  task automatic reset_values();
    logic [31:0] rdata;
    bit error;
    foreach (offsets[i]) begin
      apb(1'b0, offsets[i], '0, 4'h0, rdata, error);
      if (regs[offsets[i]].kind != KIND_RO) begin
        check(rdata === regs[offsets[i]].reset, $sformatf("reset value of %h: %h", offsets[i], rdata
              ));
      end
    end
    read_expect('h000, 32'h5043_4E01, "ID");
    read_expect('h05C, 32'h0000_0000, "SYNC_GAIN at reset");
  endtask

  task automatic access_types();
    logic [31:0] rdata;
    bit error;
    int offsets_unmapped[10] = '{
        'h034, 'h03C, 'h058, 'h060, 'h07C, 'h0B0, 'h0BC, 'h0D8, 'h100, 'hFFC
    };
    foreach (offsets[i]) begin
      int offset;
      offset = offsets[i];
      if (offset == 'h004 || offset == 'h010) continue;
      case (regs[offset].kind)
        KIND_RW: begin
          for (int pass = 0; pass < 4; pass++) begin
            logic [31:0] value;
            logic [ 3:0] strobe;
            logic [31:0] previous;
            bit          refusal;
            value  = (pass == 0) ? '1 : (pass == 1) ? '0 : $urandom;
            strobe = (pass < 2) ? 4'hF : 4'($urandom);
            apb(1'b0, offset, '0, 4'h0, previous, error);
            refusal = write_refused(offset, previous, value, strobe);
            apb(1'b1, offset, value, strobe, rdata, error);
            check(error == refusal, $sformatf("write of %h to %h with strobe %h: PSLVERR %b",
                                              value, offset, strobe, error));
            if (!refusal) begin
              for (int b = 0; b < 4; b++) begin
                if (strobe[b]) previous[b*8+:8] = value[b*8+:8];
              end
            end
            read_expect(offset, previous & regs[offset].mask, $sformatf("write back %h", offset));
          end
        end
        KIND_RO: begin
          logic [31:0] previous;
          apb(1'b0, offset, '0, 4'h0, previous, error);
          apb(1'b1, offset, ~previous, 4'hF, rdata, error);
          check(error, $sformatf("write to read-only %h without PSLVERR", offset));
        end
        default: begin
          apb(1'b1, offset, '1, 4'hF, rdata, error);
          check(!error, $sformatf("clear of %h refused", offset));
        end
      endcase
    end

    // SYNC_GAIN is mapped and read-only
    apb(1'b0, 'h05C, '0, 4'h0, rdata, error);
    check(!error, "read of SYNC_GAIN with PSLVERR");

    // Unmapped offsets
    foreach (offsets_unmapped[i]) begin
      apb(1'b0, offsets_unmapped[i], '0, 4'h0, rdata, error);
      check(error && rdata == '0, $sformatf("read of unmapped %h", offsets_unmapped[i]));
      apb(1'b1, offsets_unmapped[i], '1, 4'hF, rdata, error);
      check(error, $sformatf("write of unmapped %h", offsets_unmapped[i]));
    end
  endtask

  task automatic w1c_cases();
    pcn_events_t value;
    logic [31:0] rdata;
    bit error;

    write_reg('h018, '1);
    write_reg('h020, '1);
    value = '0;
    value.job_done = 1'b1;
    value.overrun = 1'b1;
    pulse(value);
    read_expect('h018, 32'h12, "status after job_done and overrun");
    read_expect('h020, 32'h04, "errors after overrun");

    // Clear and set of the same bit in one cycle
    apb(1'b1, 'h018, 32'h12, 4'hF, rdata, error, value);
    read_expect('h018, 32'h12, "event wins over clear");
    apb(1'b1, 'h018, 32'h12, 4'h0, rdata, error);
    read_expect('h018, 32'h12, "clear with no strobe");
    write_reg('h018, 32'h02);
    read_expect('h018, 32'h10, "partial clear");
    write_reg('h018, '1);
    write_reg('h020, '1);
    read_expect('h018, 32'h00, "cleared");
    read_expect('h020, 32'h00, "errors cleared");
  endtask

  task automatic irq_cases();
    pcn_events_t value;
    for (int bit_index = 0; bit_index < 5; bit_index++) begin
      write_reg('h01C, 32'(1) << bit_index);
      value = '0;
      case (bit_index)
        0: value.sync_done = 1'b1;
        1: value.job_done = 1'b1;
        2: value.job_timeout = 1'b1;
        3: value.listen_ant_fault = 1'b1;
        default: value.fft_sat = 1'b1;
      endcase
      check(!irq, "interrupt ahead of the event");
      pulse(value);
      @(posedge clk);
      check(irq, $sformatf("interrupt of bit %0d", bit_index));
      write_reg('h01C, 32'h1F & ~(32'(1) << bit_index));
      @(posedge clk);
      check(!irq, $sformatf("interrupt of disabled bit %0d", bit_index));
      write_reg('h018, '1);
      write_reg('h020, '1);
    end
    write_reg('h01C, 32'h1F);
  endtask

  function automatic logic [31:0] applied_word(pcn_sync_status_t value);
    return {value.tag, 4'd0, value.cp_used, 6'd0, value.eps_applied};
  endfunction

  // CP_WEIGHT above 16 is refused, also when only the strobed byte makes it so
  task automatic track_cfg_cases();
    logic [31:0] rdata;
    bit error;
    write_reg('h09C, 32'h0002_5010);
    read_expect('h09C, 32'h0002_5010, "TRACK_CFG at its reset value");

    apb(1'b1, 'h09C, 32'h00F3_FF11, 4'hF, rdata, error);
    check(error, "CP_WEIGHT 17 without PSLVERR");
    read_expect('h09C, 32'h0002_5010, "TRACK_CFG kept after a refused write");

    apb(1'b1, 'h09C, 32'h00F3_FF10, 4'hF, rdata, error);
    check(!error, "CP_WEIGHT 16 refused");
    read_expect('h09C, 32'h00F3_FF10, "TRACK_CFG at CP_WEIGHT 16");

    apb(1'b1, 'h09C, 32'h0000_001F, 4'h1, rdata, error);
    check(error, "CP_WEIGHT 31 by byte 0 alone without PSLVERR");
    read_expect('h09C, 32'h00F3_FF10, "TRACK_CFG kept after a refused byte write");

    apb(1'b1, 'h09C, 32'h0011_22FF, 4'hE, rdata, error);
    check(!error, "write without byte 0 refused");
    read_expect('h09C, 32'h0011_2210, "bytes 1 to 3 written, CP_WEIGHT kept");

    apb(1'b1, 'h09C, 32'hFFFF_FF1F, 4'h0, rdata, error);
    check(!error, "write without strobes refused");
    read_expect('h09C, 32'h0011_2210, "TRACK_CFG kept without strobes");

    apb(1'b1, 'h09C, 32'h0000_0000, 4'h1, rdata, error);
    check(!error, "CP_WEIGHT 0 refused");
    read_expect('h09C, 32'h0011_2200, "TRACK_CFG at CP_WEIGHT 0");

    write_reg('h09C, 32'h0002_5010);
    read_expect('h09C, 32'h0002_5010, "TRACK_CFG restored");
  endtask

  task automatic sync_cases();
    pcn_sync_status_t first;
    pcn_sync_status_t second;
    pcn_gain_status_t first_gain;
    pcn_gain_status_t second_gain;
    logic [31:0] first_word;
    logic [31:0] second_word;
    logic [31:0] rdata;
    bit error;
    first  = random_status();
    second = random_status();

    // Full log of 21 steps, then three steps without overflow
    first_gain.steps     = LogCountWidth'(21);
    first_gain.log_full  = 1'b1;
    second_gain.steps    = LogCountWidth'(3);
    second_gain.log_full = 1'b0;
    first_word  = {first.tag, 20'd0, 1'b1, 3'd0, 5'd21};
    second_word = {second.tag, 20'd0, 1'b0, 3'd0, 5'd3};

    publish(first, first_gain);
    read_expect('h014,
                {3'd0, 1'b1, 28'd0} | (32'(live.queue_count)) |
                (32'(live.acq_state) << 8) | (32'(live.rx_state) << 12) |
                (32'(live.acq_tag) << 16) | (32'(live.rx_tag) << 20) |
                (32'(live.listen_ant) << 24) | (32'(live.next_tag) << 4),
                "pending set");
    read_expect('h040, first.timing_index, "timing of the first status");

    // A new status between the timing read and the other reads
    publish(second, second_gain);
    read_expect('h044, {first.tag, 1'b0, first.eps_int_valid, first.eps_int, first.eps_frac},
                "frequency snapshot");
    read_expect('h048, {2'd0, 10'(first.start_sc), first.burst_mask, first.metric_peak},
                "metric snapshot");
    read_expect('h04C, {first.power[1], first.power[0]}, "power 0 and 1 snapshot");
    read_expect('h050, {first.power[3], first.power[2]}, "power 2 and 3 snapshot");
    read_expect('h054, applied_word(first), "applied fraction snapshot");
    read_expect('h05C, first_word, "gain log snapshot");
    read_expect('h020, 32'h00, "no overwrite after a consumed status");
    read_expect('h040, second.timing_index, "timing of the second status");
    read_expect('h044, {
                second.tag, 1'b0, second.eps_int_valid, second.eps_int, second.eps_frac},
                "second snapshot");
    read_expect('h054, applied_word(second), "second applied fraction snapshot");
    read_expect('h05C, second_word, "second gain log snapshot");

    // Writes to SYNC_GAIN are refused and change nothing
    apb(1'b1, 'h05C, ~second_word, 4'hF, rdata, error);
    check(error, "write to SYNC_GAIN without PSLVERR");
    apb(1'b1, 'h05C, 32'h0000_011F, 4'h3, rdata, error);
    check(error, "byte write to SYNC_GAIN without PSLVERR");
    read_expect('h05C, second_word, "SYNC_GAIN kept after writes");

    // Overwrite
    publish(first, first_gain);
    publish(second, second_gain);
    read_expect('h020, 32'h08, "status overwritten");
    apb(1'b0, 'h018, '0, 4'h0, rdata, error);
    check(rdata[4], "error interrupt on overwrite");
    read_expect('h040, second.timing_index, "newest status kept");
    read_expect('h05C, second_word, "gain log of the newest status");

    // Publish in the cycle of the timing read
    write_reg('h020, '1);
    publish(first, first_gain);
    apb(1'b0, 'h040, '0, 4'h0, rdata, error, '0, 1'b1, second, second_gain);
    check(rdata == first.timing_index, "timing read in the publish cycle");
    read_expect('h044, {first.tag, 1'b0, first.eps_int_valid, first.eps_int, first.eps_frac},
                "snapshot of the older status");
    read_expect('h054, applied_word(first), "applied fraction of the older status");
    read_expect('h05C, first_word, "gain log of the older status");
    read_expect('h020, 32'h00, "no overwrite when the read consumes in that cycle");
    read_expect('h040, second.timing_index, "newer status waits");
    read_expect('h05C, second_word, "gain log of the newer status");
    write_reg('h018, '1);
    write_reg('h020, '1);
  endtask

  task automatic counter_cases();
    pcn_events_t value;
    logic [31:0] rdata;
    bit error;

    value = '0;
    value.job_done = 1'b1;
    value.false_alarm = 1'b1;
    write_reg('h004, 32'h2);
    repeat (3) pulse(value);
    read_expect('h0C4, 32'd3, "job done count");
    read_expect('h0C0, 32'd3, "false alarm count");
    read_expect('h004, 32'h0, "counter clear reads as zero");

    // Clear in the cycle of an increment
    apb(1'b1, 'h004, 32'h2, 4'h1, rdata, error, value);
    read_expect('h0C4, 32'd0, "clear wins over increment");
    apb(1'b1, 'h004, 32'h2, 4'hE, rdata, error);
    pulse(value);
    read_expect('h0C4, 32'd1, "clear needs the byte strobe");

    // Saturation from a preset value, in the device and in the model
    @(negedge clk);
    u_csr.count_q[1] = 32'hFFFF_FFFE;
    model_count[1]   = 32'hFFFF_FFFE;
    repeat (3) pulse(value);
    read_expect('h0C4, 32'hFFFF_FFFF, "counter saturates");
    write_reg('h004, 32'h2);
    read_expect('h0C4, 32'h0, "saturated counter cleared");
  endtask

  task automatic job_cases();
    logic [31:0] rdata;
    bit error;
    write_reg('h00C, 32'h1234_5678);
    @(negedge clk);
    live.queue_count = 4'd3;
    apb(1'b1, 'h010, {4'd0, 10'd24, 2'd3, 16'd2048}, 4'hF, rdata, error);
    @(posedge clk);
    check(
        job_push && job.window_start == 32'h1234_5678 && job.window_len == 16'd2048 &&
          job.mcs == MCS_QAM256 && job.nsym == 10'd24 && job.tag == '0,
        "job push fields");
    @(posedge clk);
    check(!job_push, "job push is one cycle");

    // Byte strobes merge with the previous value
    apb(1'b1, 'h010, 32'hFFFF_0001, 4'h1, rdata, error);
    @(posedge clk);
    check(job_push && job.window_len == 16'h0801 && job.nsym == 10'd24, "partial job write");
    write_reg('h004, 32'h1);
    @(posedge clk);
    check(arm, "arm");
    write_reg('h004, 32'h0);
  endtask

  task automatic reset_case();
    logic [31:0] rdata;
    bit error;

    // Reset in the middle of an access
    @(negedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= 12'h008;
    pwdata  <= 32'h0;
    pstrb   <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    check(!pready && !pslverr && prdata == '0 && !irq, "outputs low in reset");
    repeat (3) @(posedge clk);
    check(!pready, "pready low in reset");
    psel    <= 1'b0;
    penable <= 1'b0;
    @(negedge clk);
    rst_n = 1'b1;

    // The first cycle after reset starts an access
    apb(1'b0, 'h008, '0, 4'h0, rdata, error);
    check(rdata == 32'h0010_400F && !error, "access right after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  task automatic random_traffic(int count);
    logic [31:0] rdata;
    bit error;
    background_on = 1'b1;
    for (int i = 0; i < count; i++) begin
      int offset;
      int pick;
      pick = int'($urandom_range(0, 99));
      if (pick < 85) begin
        offset = offsets[$urandom_range(0, offsets.size()-1)];
      end else begin
        offset = int'($urandom_range(0, 1023)) * 4;
      end
      // Counter clears are kept rare so that counts can grow
      if (offset == 'h004 && $urandom_range(0, 9) != 0) begin
        apb(1'b0, offset, '0, 4'h0, rdata, error);
      end else begin
        apb(1'($urandom), offset, $urandom, 4'($urandom), rdata, error);
      end
      repeat ($urandom_range(0, 3)) @(posedge clk);
      if ($urandom_range(0, 99) < 20) begin
        @(negedge clk);
        live = random_live();
      end
    end
    background_on = 1'b0;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(11));
    passed = 0;
    failed = 0;
    cycle  = 0;
    build_table();
    background_on         = 1'b0;
    directed_events       = '0;
    directed_status_valid = 1'b0;
    directed_status       = '0;
    directed_gain         = '0;
    live                  = random_live();
    psel                  = 1'b0;
    penable               = 1'b0;
    pwrite                = 1'b0;
    paddr                 = '0;
    pwdata                = '0;
    pstrb                 = '0;
    pprot                 = '0;

    rst_n                 = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    reset_values();
    access_types();
    track_cfg_cases();
    w1c_cases();
    irq_cases();
    sync_cases();
    counter_cases();
    job_cases();
    random_traffic(RandomAccesses);
    reset_case();
    reset_values();
    random_traffic(RandomAccesses / 4);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
