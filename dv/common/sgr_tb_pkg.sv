package sgr_tb_pkg;
  import sgr_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam int unsigned GRID_COLUMNS = 64;

  // VIRTUAL ARRAY
  // Transmitters sit side by side in azimuth, 64 / NUM_RX to a row, and further transmitters open
  // a new elevation row. The channel map written by the tests uses the same positions.
  function automatic int unsigned array_column(int unsigned v);
    int unsigned per_row = GRID_COLUMNS / NUM_RX;
    return ((v / NUM_RX) % per_row) * NUM_RX + v % NUM_RX;
  endfunction

  function automatic int unsigned array_row(int unsigned v);
    return (v / NUM_RX) / (GRID_COLUMNS / NUM_RX);
  endfunction

  // RANDOM SOURCE
  class sgr_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = 64'h9e37_79b9_7f4a_7c15 ^ (seed * 64'hbf58_476d_1ce4_e5b9);
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return 32'((state * 64'h2545_f491_4f6c_dd1d) >> 32);
    endfunction

    function int unsigned below(int unsigned bound);
      return (bound == 0) ? 0 : next() % bound;
    endfunction

    function real uniform();
      return (real'(next()) + 0.5) / 4294967296.0;
    endfunction

    function real gauss();
      return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
    endfunction
  endclass

  // SCENE
  typedef struct {
    real range_bin;
    real doppler_bin;
    real azimuth;      // degrees
    real elevation;    // degrees
    real amplitude;    // dB full scale
    real phase;        // radians
  } target_t;

  typedef struct {
    int  frame;      // -1 for every frame
    int  chirp;
    int  start;      // first sample
    int  length;
    real amplitude;  // dB full scale
    int  ports;      // bit mask
  } interferer_t;

  // Same value in every port model, so a random phase can be shared by all channels
  function automatic real hash_uniform(longint unsigned key);
    longint unsigned z = key + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    z = z ^ (z >> 31);
    return (real'(z >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  // Terms of one channel that stay fixed over a chirp
  class sgr_chirp_terms;
    real target_amplitude[$];
    real target_offset   [$];  // phase from the array position
    real spread_amplitude[$];
    real spread_phase    [$];  // turns

    // Transmit plan of a Doppler-division frame, set before chirp_terms()
    bit                ddm = 1'b0;
    int unsigned       bands_log2 = 0;
    logic [NUM_TX-1:0] tx_enable = '0;
    int unsigned       tx_band [NUM_TX];
  endclass

  class sgr_scene;
    target_t     targets    [$];
    target_t     spreads    [$];  // a new random phase every loop, so the power fills the row
    interferer_t interferers[$];
    real         noise           = 1.0;  // rms per component in LSB
    real         dc_i            = 0.0;
    real         dc_q            = 0.0;
    int unsigned seed            = 1;

    // One item a line: "target range doppler azimuth elevation amplitude [phase]",
    // "spread range amplitude", "interferer frame chirp start length amplitude ports",
    // "noise rms", "dc i q", "seed n".
    function void load(string path);
      int fd = $fopen(path, "r");
      string line;
      if (fd == 0) $fatal(1, "TEST FAILED cannot open scene %s", path);
      while (!$feof(
          fd
      )) begin
        string keyword;
        if ($fgets(line, fd) == 0) break;
        if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
        if ($sscanf(line, "%s", keyword) != 1) continue;
        if (keyword == "target") begin
          target_t target;
          int count;
          target.phase = 0.0;
          count = $sscanf(
              line,
              "target %f %f %f %f %f %f",
              target.range_bin,
              target.doppler_bin,
              target.azimuth,
              target.elevation,
              target.amplitude,
              target.phase
          );
          if (count < 5) $fatal(1, "TEST FAILED bad scene line: %s", line);
          targets.push_back(target);
        end else if (keyword == "spread") begin
          target_t target = '{default: 0.0};
          if ($sscanf(line, "spread %f %f", target.range_bin, target.amplitude) != 2) begin
            $fatal(1, "TEST FAILED bad scene line: %s", line);
          end
          spreads.push_back(target);
        end else if (keyword == "interferer") begin
          interferer_t burst;
          if ($sscanf(
                  line,
                  "interferer %d %d %d %d %f %h",
                  burst.frame,
                  burst.chirp,
                  burst.start,
                  burst.length,
                  burst.amplitude,
                  burst.ports
              ) != 6) begin
            $fatal(1, "TEST FAILED bad scene line: %s", line);
          end
          interferers.push_back(burst);
        end else if (keyword == "noise") begin
          void'($sscanf(line, "noise %f", noise));
        end else if (keyword == "dc") begin
          void'($sscanf(line, "dc %f %f", dc_i, dc_q));
        end else if (keyword == "seed") begin
          void'($sscanf(line, "seed %d", seed));
        end else begin
          $fatal(1, "TEST FAILED unknown scene item: %s", line);
        end
      end
      $fclose(fd);
    endfunction

    // The scene must not change between this call and the last signal() of the chirp.
    function void chirp_terms(int frame, int unsigned rx, int unsigned c, sgr_chirp_terms terms);
      int unsigned v = (c % NUM_TX) * NUM_RX + rx;
      real column = real'(array_column(v));
      real row = real'(array_row(v));
      longint unsigned loop = terms.ddm ? longint'(c) : longint'(c / NUM_TX);
      terms.target_amplitude.delete();
      terms.target_offset.delete();
      terms.spread_amplitude.delete();
      terms.spread_phase.delete();
      foreach (targets[t]) begin
        real az = targets[t].azimuth * PI / 180.0;
        real el = targets[t].elevation * PI / 180.0;
        real amplitude = 32768.0 * (10.0 ** (targets[t].amplitude / 20.0));
        if (terms.ddm) begin
          real sum_re = 0.0;
          real sum_im = 0.0;
          for (int unsigned k = 0; k < NUM_TX; k++) begin
            real phase;
            if (!terms.tx_enable[k]) continue;
            phase = PI * (real'(array_column(k * NUM_RX + rx)) * $sin(az) * $cos(el) +
                          real'(array_row(k * NUM_RX + rx)) * $sin(el)) + band_phase(terms, k, c);
            sum_re += $cos(phase);
            sum_im += $sin(phase);
          end
          terms.target_amplitude.push_back(amplitude * $sqrt(sum_re * sum_re + sum_im * sum_im));
          terms.target_offset.push_back($atan2(sum_im, sum_re));
        end else begin
          terms.target_amplitude.push_back(amplitude);
          terms.target_offset.push_back(PI * (column * $sin(az) * $cos(el) + row * $sin(el)));
        end
      end
      foreach (spreads[t]) begin
        longint unsigned key = (longint'(seed) << 48) ^ (longint'(frame) << 32) ^ (loop << 8) ^
                               longint'(t);
        real amplitude = 32768.0 * (10.0 ** (spreads[t].amplitude / 20.0));
        real turns = hash_uniform(key);
        if (terms.ddm) begin
          real sum_re = 0.0;
          real sum_im = 0.0;
          for (int unsigned k = 0; k < NUM_TX; k++) begin
            if (!terms.tx_enable[k]) continue;
            sum_re += $cos(band_phase(terms, k, c));
            sum_im += $sin(band_phase(terms, k, c));
          end
          amplitude *= $sqrt(sum_re * sum_re + sum_im * sum_im);
          turns += $atan2(sum_im, sum_re) / (2.0 * PI);
        end
        terms.spread_amplitude.push_back(amplitude);
        terms.spread_phase.push_back(turns);
      end
    endfunction

    // Band phase 2 pi b c / M of transmitter k on chirp c, reduced to one turn first
    function real band_phase(sgr_chirp_terms terms, int unsigned k, int unsigned c);
      int unsigned bands = 1 << terms.bands_log2;
      return 2.0 * PI * real'((terms.tx_band[k] * c) % bands) / real'(bands);
    endfunction

    // Noise-free value of receive channel rx, chirp c, sample k, as (I, Q) in LSB, from the terms
    // that chirp_terms() gave for the channel and chirp.
    function void signal(int frame, int port, int unsigned rx, int unsigned c, int unsigned k,
                         int unsigned n_log2, int unsigned l_log2, sgr_chirp_terms terms,
                         output real re, output real im);
      real n = real'(1 << n_log2);
      real loops = real'(1 << l_log2);
      // loops, transmit slots included, and one chirp a loop in a DDM frame
      real slow_time = terms.ddm ? real'(c) : real'(c) / real'(NUM_TX);
      re = dc_i;
      im = dc_q;
      foreach (targets[t]) begin
        real phase = 2.0 * PI * (targets[t].range_bin * real'(k) / n +
                                 targets[t].doppler_bin * slow_time / loops)
                     + terms.target_offset[t] + targets[t].phase;
        re += terms.target_amplitude[t] * $cos(phase);
        im += terms.target_amplitude[t] * $sin(phase);
      end
      foreach (spreads[t]) begin
        real phase = 2.0 * PI * (spreads[t].range_bin * real'(k) / n + terms.spread_phase[t]);
        re += terms.spread_amplitude[t] * $cos(phase);
        im += terms.spread_amplitude[t] * $sin(phase);
      end
      foreach (interferers[b]) begin
        if ((interferers[b].frame < 0 || interferers[b].frame == frame) &&
            interferers[b].chirp == int'(c) && interferers[b].ports[port] &&
            int'(k) >= interferers[b].start && int'(k) < interferers[b].start + interferers[b].length) begin
          real t = real'(int'(k) - interferers[b].start);
          real amplitude = 32768.0 * (10.0 ** (interferers[b].amplitude / 20.0));
          real phase = PI * t * t / real'(interferers[b].length) + 0.3 * real'(rx);
          re += amplitude * $cos(phase);
          im += amplitude * $sin(phase);
        end
      end
    endfunction
  endclass

  function automatic logic [15:0] quantize(real value);
    real rounded = $floor(value + 0.5);
    if (rounded > 32767.0) return 16'sd32767;
    if (rounded < -32768.0) return -16'sd32768;
    return 16'(int'(rounded));
  endfunction

endpackage
