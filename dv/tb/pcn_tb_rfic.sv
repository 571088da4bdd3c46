// =============================================================================
// pcn_tb_rfic.sv : RFIC and channel model
// =============================================================================

module pcn_tb_rfic
  import pcn_pkg::*;
  import pcn_tb_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 run_i,
  input  logic [GainWidth-1:0]                 gain_i,
  output logic                                 valid_o,
  output logic [NumAnt-1:0][RawWidth-1:0]      i_o,
  output logic [NumAnt-1:0][RawWidth-1:0]      q_o
);

  localparam int  GainHistory    = 16;
  localparam int  RawMax         = 2047;
  localparam int  RawMin         = -2048;
  localparam int  ReferenceGain  = 64;
  localparam int  InterpHalf     = 16;
  localparam int  CfoLead        = 64;
  localparam real SaturatedLevel = 1.0e5;
  localparam real Pi             = 3.14159265358979323846;

  typedef enum int {
    ANT_GOOD,
    ANT_DEAD,
    ANT_SATURATED,
    ANT_STUCK
  } ant_state_e;

  // ---------------------------------------------------------------------------
  // Channel settings
  // ---------------------------------------------------------------------------
  int          signal_length;
  real         noise_rms;
  real         drift;
  int          drift_origin;
  longint unsigned noise_state;
  ant_state_e  ant_state[NumAnt];
  real         stuck_re[NumAnt];
  real         stuck_im[NumAnt];

  // quadrature imbalance of each antenna, q' = alpha q + beta i
  real         iq_alpha[NumAnt];
  real         iq_beta[NumAnt];

  // stretches of one antenna taken at a higher RFIC gain than the gain word
  int          boost_ant[$];
  int          boost_from[$];
  int          boost_to[$];
  real         boost_linear[$];

  // bursts after multipath, antenna by antenna, end to end in one array
  int          burst_start[$];
  int          burst_span[$];
  int          burst_base[$];
  real         burst_eps[$];
  real         burst_gain[$];
  real         rx_re[$];
  real         rx_im[$];

  // library of a random job stream, placed by the APB host
  int          library_span[$];
  int          library_base[$];
  int unsigned placed;

  // tones
  real         tone_freq[$];
  real         tone_rms[$];
  int          tone_start[$];
  int          tone_stop[$];
  real         tone_phase[$];

  // noise that comes with a burst, on top of noise_rms
  int          extra_start[$];
  int          extra_stop[$];
  real         extra_rms[$];

  // carrier phase, accumulated strobe by strobe
  real         carrier_phase;

  // ---------------------------------------------------------------------------
  // Gain response state
  // ---------------------------------------------------------------------------
  int unsigned          phase;
  logic [GainWidth-1:0] gain_seen[GainHistory];
  logic [GainWidth-1:0] gain_first;
  logic [GainWidth-1:0] gain_last;
  bit                   started;

  // ---------------------------------------------------------------------------
  // Channel file
  // ---------------------------------------------------------------------------
  // A burst line places the burst; a library line only stores it.
  function automatic void read_burst(int fd, string line);
    string key;
    int    start;
    int    mcs;
    int    nsym;
    bit    stored;
    int    length;
    int    taps;
    int    delay[$];
    real   gain_re[NumAnt][$];
    real   gain_im[NumAnt][$];
    real   tx_re[];
    real   tx_im[];
    real   eps;
    real   value[2*NumAnt];
    int    tap_delay;
    int    span;
    int    base;
    int    count;

    stored = line.substr(0, 6) == "library";
    if (stored) begin
      count = $sscanf(line, "%s %d %d %d %d %d", key, start, length, taps, mcs, nsym);
      eps   = 0.0;
      count = count == 6 ? 5 : 0;
    end else begin
      count = $sscanf(line, "%s %d %d %f %d", key, start, length, eps, taps);
    end
    if (count != 5 || length < 1 || taps < 1) begin
      tb_fail({"channel.txt: bad burst line: ", line});
      return;
    end
    span = length;
    for (int k = 0; k < taps; k++) begin
      void'($fgets(line, fd));
      count = $sscanf(line, "%s %d %f %f %f %f %f %f %f %f", key, tap_delay, value[0], value[1],
                      value[2], value[3], value[4], value[5], value[6], value[7]);
      if (count != 2 + 2 * NumAnt || key != "tap" || tap_delay < 0) begin
        tb_fail({"channel.txt: bad tap line: ", line});
        return;
      end
      delay.push_back(tap_delay);
      for (int a = 0; a < NumAnt; a++) begin
        gain_re[a].push_back(value[2*a]);
        gain_im[a].push_back(value[2*a+1]);
      end
      if (length + tap_delay > span) span = length + tap_delay;
    end

    tx_re = new[length];
    tx_im = new[length];
    for (int m = 0; m < length; m++) begin
      count = $fscanf(fd, "%f %f", tx_re[m], tx_im[m]);
      if (count != 2) begin
        tb_fail($sformatf("channel.txt: burst at %0d ends after %0d of %0d samples", start, m,
                          length));
        return;
      end
    end
    void'($fgets(line, fd));

    // multipath, one convolution per antenna
    base = rx_re.size();
    for (int k = 0; k < NumAnt * span; k++) begin
      rx_re.push_back(0.0);
      rx_im.push_back(0.0);
    end
    for (int a = 0; a < NumAnt; a++) begin
      for (int k = 0; k < taps; k++) begin
        for (int m = 0; m < length; m++) begin
          int slot;
          slot        = base + a * span + m + delay[k];
          rx_re[slot] += gain_re[a][k] * tx_re[m] - gain_im[a][k] * tx_im[m];
          rx_im[slot] += gain_re[a][k] * tx_im[m] + gain_im[a][k] * tx_re[m];
        end
      end
    end
    if (stored) begin
      library_span.push_back(span);
      library_base.push_back(base);
      library_mcs.push_back(mcs);
      library_nsym.push_back(nsym);
      return;
    end
    burst_start.push_back(start);
    burst_span.push_back(span);
    burst_base.push_back(base);
    burst_eps.push_back(eps);
    for (int a = 0; a < NumAnt; a++) burst_gain.push_back(1.0);
  endfunction

  // Bursts of the stream join the list in the order the host places them.
  function automatic void take_placements();
    int entry;
    while (placed < place_library.size()) begin
      entry = place_library[placed];
      if (entry < 0 || entry >= library_span.size()) begin
        tb_fail($sformatf("placement of library burst %0d, which does not exist", entry));
      end else begin
        burst_start.push_back(place_start[placed]);
        burst_span.push_back(library_span[entry]);
        burst_base.push_back(library_base[entry]);
        burst_eps.push_back(place_eps[placed]);
        for (int a = 0; a < NumAnt; a++) burst_gain.push_back(place_gain[NumAnt*placed+a]);
      end
      placed++;
    end
  endfunction

  function automatic void read_channel();
    int    fd;
    string line;
    string key;
    string word;
    int    count;
    int    number;
    real   value[NumAnt+2];
    int    start;
    int    stop;
    int    seed_value;
    real   ppm;

    signal_length = 0;
    noise_rms     = 0.0;
    drift         = 0.0;
    drift_origin  = 0;
    seed_value    = 1;
    carrier_phase = 0.0;
    for (int a = 0; a < NumAnt; a++) begin
      ant_state[a] = ANT_GOOD;
      iq_alpha[a]  = 1.0;
      iq_beta[a]   = 0.0;
    end

    fd = $fopen({outdir, "/channel.txt"}, "r");
    if (fd == 0) begin
      tb_fail({"cannot open ", outdir, "/channel.txt"});
      return;
    end
    while ($fgets(line, fd) != 0) begin
      key   = "";
      count = $sscanf(line, "%s", key);
      if (count < 1 || key.len() == 0 || key[0] == "#") continue;
      case (key)
        "length":    count = $sscanf(line, "%s %d", key, signal_length);
        "seed":      count = $sscanf(line, "%s %d", key, seed_value);
        "noise_rms": count = $sscanf(line, "%s %f", key, noise_rms);
        "ref":       count = $sscanf(line, "%s %d", key, drift_origin);
        "ppm": begin
          count = $sscanf(line, "%s %f", key, ppm);
          drift = ppm * 1.0e-6;
        end
        "fault": begin
          // The stuck values are scanned apart, because one simulator's
          // $sscanf returns -1 when the line ends before every conversion.
          count = $sscanf(line, "%s %s %d", key, word, number);
          if (count != 3 || number < 0 || number >= NumAnt) begin
            tb_fail({"channel.txt: bad fault line: ", line});
            count = 2;
          end else if (word == "dead") begin
            ant_state[number] = ANT_DEAD;
          end else if (word == "saturated") begin
            ant_state[number] = ANT_SATURATED;
          end else if (word == "stuck" &&
                       $sscanf(line, "%s %s %d %f %f", key, word, number, value[0], value[1]) == 5)
          begin
            ant_state[number] = ANT_STUCK;
            stuck_re[number]  = value[0];
            stuck_im[number]  = value[1];
          end else begin
            tb_fail({"channel.txt: bad fault line: ", line});
          end
          count = 2;
        end
        "span": begin
          // an antenna dead or saturated over a span of samples only
          count = $sscanf(line, "%s %s %d %d %d", key, word, number, start, stop);
          if (count != 5 || number < 0 || number >= NumAnt || stop < start ||
              !(word == "dead" || word == "saturated")) begin
            tb_fail({"channel.txt: bad span line: ", line});
          end else begin
            span_ant.push_back(number);
            span_kind.push_back(word == "dead" ? 1 : 2);
            span_from.push_back(start);
            span_to.push_back(stop);
          end
          count = 2;
        end
        "tone": begin
          count = $sscanf(line, "%s %f %f %d %d %f %f %f %f", key, value[0], value[1], start,
                          stop, value[2], value[3], value[4], value[5]);
          if (count != 5 + NumAnt) begin
            tb_fail({"channel.txt: bad tone line: ", line});
          end else begin
            tone_freq.push_back(value[0]);
            tone_rms.push_back(value[1]);
            tone_start.push_back(start);
            tone_stop.push_back(stop);
            for (int a = 0; a < NumAnt; a++) tone_phase.push_back(value[2+a]);
          end
          count = 2;
        end
        "iq": begin
          count = $sscanf(line, "%s %d %f %f", key, number, value[0], value[1]);
          if (count != 4 || number < 0 || number >= NumAnt) begin
            tb_fail({"channel.txt: bad iq line: ", line});
          end else begin
            iq_alpha[number] = value[0];
            iq_beta[number]  = value[1];
          end
          count = 2;
        end
        "boost": begin
          count = $sscanf(line, "%s %d %d %d %f", key, number, start, stop, value[0]);
          if (count != 5 || number < 0 || number >= NumAnt || stop < start) begin
            tb_fail({"channel.txt: bad boost line: ", line});
          end else begin
            boost_ant.push_back(number);
            boost_from.push_back(start);
            boost_to.push_back(stop);
            boost_linear.push_back(10.0 ** (value[0] / 20.0));
          end
          count = 2;
        end
        "noise": begin
          count = $sscanf(line, "%s %d %d %f", key, start, stop, value[0]);
          if (count != 4 || stop < start || value[0] < 0.0) begin
            tb_fail({"channel.txt: bad noise line: ", line});
          end else begin
            extra_start.push_back(start);
            extra_stop.push_back(stop);
            extra_rms.push_back(value[0]);
          end
          count = 2;
        end
        "burst", "library": begin
          read_burst(fd, line);
          count = 2;
        end
        default: begin
          tb_fail({"channel.txt: unknown line: ", line});
          count = 2;
        end
      endcase
      if (count != 2) tb_fail({"channel.txt: bad line: ", line});
    end
    $fclose(fd);

    noise_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed_value) * 64'hBF58_476D_1CE4_E5B9);
    if (noise_state == 0) noise_state = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Noise
  // ---------------------------------------------------------------------------
  function automatic real uniform();
    longint unsigned scrambled;
    noise_state ^= noise_state >> 12;
    noise_state ^= noise_state << 25;
    noise_state ^= noise_state >> 27;
    scrambled = noise_state * 64'h2545_F491_4F6C_DD1D;
    return (real'(scrambled >> 11) + 1.0) / 9007199254740992.0;
  endfunction

  // two independent unit normals by the Box-Muller transform
  function automatic void normal_pair(output real first, output real second);
    real radius;
    real angle;
    radius = $sqrt(-2.0 * $ln(uniform()));
    angle  = 2.0 * Pi * uniform();
    first  = radius * $cos(angle);
    second = radius * $sin(angle);
  endfunction

  // ---------------------------------------------------------------------------
  // One sample period of the four antennas, at gain word 64
  // ---------------------------------------------------------------------------
  function automatic real interp_weight(real x);
    real sinc;
    if (x == 0.0) sinc = 1.0;
    else sinc = $sin(Pi * x) / (Pi * x);
    return sinc * (0.5 + 0.5 * $cos(Pi * x / InterpHalf));
  endfunction

  function automatic void add_bursts(int n, inout real re[NumAnt], inout real im[NumAnt]);
    real position;
    int  whole;
    real weight[2*InterpHalf];
    int  slot;

    for (int b = 0; b < burst_start.size(); b++) begin
      if (drift == 0.0) begin
        whole = n - burst_start[b];
        if (whole < 0 || whole >= burst_span[b]) continue;
        for (int a = 0; a < NumAnt; a++) begin
          slot = burst_base[b] + a * burst_span[b] + whole;
          re[a] += rx_re[slot] * burst_gain[NumAnt*b+a];
          im[a] += rx_im[slot] * burst_gain[NumAnt*b+a];
        end
        continue;
      end

      // Receiver sample n sees transmitter time ref + (n - ref)(1 + drift).
      position = real'(drift_origin) + real'(n - drift_origin) * (1.0 + drift) -
                 real'(burst_start[b]);
      whole    = $rtoi($floor(position));
      if (whole + InterpHalf < 0 || whole - InterpHalf >= burst_span[b]) continue;
      for (int t = -InterpHalf + 1; t <= InterpHalf; t++)
        weight[t+InterpHalf-1] = interp_weight(position - real'(whole) - real'(t));
      for (int t = -InterpHalf + 1; t <= InterpHalf; t++) begin
        if (whole + t < 0 || whole + t >= burst_span[b]) continue;
        for (int a = 0; a < NumAnt; a++) begin
          slot = burst_base[b] + a * burst_span[b] + whole + t;
          re[a] += rx_re[slot] * weight[t+InterpHalf-1] * burst_gain[NumAnt*b+a];
          im[a] += rx_im[slot] * weight[t+InterpHalf-1] * burst_gain[NumAnt*b+a];
        end
      end
    end
  endfunction

  // The carrier offset of the last listed burst whose lead-in has begun holds.
  function automatic void rotate(int n, inout real re[NumAnt], inout real im[NumAnt]);
    real eps;
    real c;
    real s;
    real x;
    eps = 0.0;
    for (int b = 0; b < burst_start.size(); b++)
      if (n >= burst_start[b] - CfoLead) eps = burst_eps[b];
    carrier_phase += 2.0 * Pi * eps / FftSize;
    carrier_phase -= 2.0 * Pi * $floor(carrier_phase / (2.0 * Pi));
    c = $cos(carrier_phase);
    s = $sin(carrier_phase);
    for (int a = 0; a < NumAnt; a++) begin
      x     = re[a] * c - im[a] * s;
      im[a] = re[a] * s + im[a] * c;
      re[a] = x;
    end
  endfunction

  function automatic void add_tones(int n, inout real re[NumAnt], inout real im[NumAnt]);
    real angle;
    for (int k = 0; k < tone_freq.size(); k++) begin
      if (n < tone_start[k] || n >= tone_stop[k]) continue;
      for (int a = 0; a < NumAnt; a++) begin
        angle = 2.0 * Pi * tone_freq[k] * real'(n) / FftSize + tone_phase[NumAnt*k+a];
        re[a] += tone_rms[k] * $cos(angle);
        im[a] += tone_rms[k] * $sin(angle);
      end
    end
  endfunction

  function automatic void channel_sample(int n, output real value[2*NumAnt]);
    real re[NumAnt];
    real im[NumAnt];
    real first;
    real second;

    for (int a = 0; a < NumAnt; a++) begin
      re[a] = 0.0;
      im[a] = 0.0;
    end
    take_placements();
    if (n < signal_length) begin
      add_bursts(n, re, im);
      rotate(n, re, im);
      add_tones(n, re, im);
      for (int a = 0; a < NumAnt; a++) begin
        normal_pair(first, second);
        re[a] += first * noise_rms / $sqrt(2.0);
        im[a] += second * noise_rms / $sqrt(2.0);
      end
      for (int k = 0; k < extra_rms.size(); k++) begin
        if (n < extra_start[k] || n >= extra_stop[k]) continue;
        for (int a = 0; a < NumAnt; a++) begin
          normal_pair(first, second);
          re[a] += first * extra_rms[k] / $sqrt(2.0);
          im[a] += second * extra_rms[k] / $sqrt(2.0);
        end
      end
      for (int a = 0; a < NumAnt; a++) im[a] = iq_alpha[a] * im[a] + iq_beta[a] * re[a];
      for (int k = 0; k < boost_ant.size(); k++) begin
        if (n < boost_from[k] || n >= boost_to[k]) continue;
        re[boost_ant[k]] *= boost_linear[k];
        im[boost_ant[k]] *= boost_linear[k];
      end
      for (int a = 0; a < NumAnt; a++) begin
        case (ant_state[a])
          ANT_DEAD: begin
            re[a] = 0.0;
            im[a] = 0.0;
          end
          ANT_SATURATED: begin
            re[a] = uniform() < 0.5 ? -SaturatedLevel : SaturatedLevel;
            im[a] = uniform() < 0.5 ? -SaturatedLevel : SaturatedLevel;
          end
          ANT_STUCK: begin
            re[a] = stuck_re[a];
            im[a] = stuck_im[a];
          end
          default: ;
        endcase
      end
      for (int k = 0; k < span_ant.size(); k++) begin
        if (n < span_from[k] || n >= span_to[k]) continue;
        if (span_kind[k] == 1) begin
          re[span_ant[k]] = 0.0;
          im[span_ant[k]] = 0.0;
        end else begin
          re[span_ant[k]] = uniform() < 0.5 ? -SaturatedLevel : SaturatedLevel;
          im[span_ant[k]] = uniform() < 0.5 ? -SaturatedLevel : SaturatedLevel;
        end
      end
    end
    for (int a = 0; a < NumAnt; a++) begin
      value[2*a]   = re[a];
      value[2*a+1] = im[a];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Gain, DC and the converter
  // ---------------------------------------------------------------------------
  function automatic int quantize(real value);
    if (value > RawMax) return RawMax;
    if (value < RawMin) return RawMin;
    return round_real(value);
  endfunction

  initial begin
    valid_o    = 1'b0;
    i_o        = '0;
    q_o        = '0;
    phase      = 0;
    started    = 1'b0;
    rf_strobes = 0;
    placed     = 0;
    wait (args_ready);
    read_channel();
    channel_length = signal_length;
    library_ready  = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Strobes
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    real                  stim[2*NumAnt];
    real                  linear;
    real                  dc_linear;
    logic [GainWidth-1:0] gain_force;
    int                   level[2*NumAnt];
    logic [NumAnt-1:0][RawWidth-1:0] next_i;
    logic [NumAnt-1:0][RawWidth-1:0] next_q;

    if (run_i) begin
      if (!started) begin
        started    = 1'b1;
        gain_first = gain_i;
        gain_last  = gain_i;
        $fdisplay(fd_gain, "%0d %0d %0d", cycle, rf_strobes, gain_i);
      end else if (gain_i !== gain_last) begin
        gain_last = gain_i;
        $fdisplay(fd_gain, "%0d %0d %0d", cycle, rf_strobes, gain_i);
      end

      if (phase == 0) begin
        gain_seen[rf_strobes%GainHistory] = gain_i;
        if (rf_latency == 0) gain_force = gain_i;
        else if (rf_strobes < rf_latency) gain_force = gain_first;
        else gain_force = gain_seen[(rf_strobes-rf_latency)%GainHistory];

        channel_sample(int'(rf_strobes), stim);
        linear    = 10.0 ** ((real'(gain_force) - ReferenceGain) / 20.0);
        dc_linear = dc_scales_with_gain ? linear : 1.0;
        for (int a = 0; a < NumAnt; a++) begin
          level[2*a]   = quantize(stim[2*a] * linear + dc_offset[2*a] * dc_linear);
          level[2*a+1] = quantize(stim[2*a+1] * linear + dc_offset[2*a+1] * dc_linear);
          next_i[a]    = RawWidth'(level[2*a]);
          next_q[a]    = RawWidth'(level[2*a+1]);
        end

        // The block samples the strobe at the next edge.
        $fdisplay(fd_rf, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle + 1, rf_strobes,
                  gain_force, level[0], level[1], level[2], level[3], level[4], level[5], level[6],
                  level[7]);
        valid_o <= 1'b1;
        i_o     <= next_i;
        q_o     <= next_q;
        rf_strobes++;
      end else begin
        valid_o <= 1'b0;
      end
      phase = (phase + 1) % CyclesPerSample;
    end
  end

endmodule
