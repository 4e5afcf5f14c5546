// =============================================================================
// lx_chan_train.sv : delay-code eyes, drift and training modes
// =============================================================================

module lx_chan_train
  import lx_pkg::*;
  import lx_tb_points_pkg::*;
();

  localparam int NUM_KINDS = 4;
  localparam int NUM_LANES = 2;
  localparam int BURST_PHASES = 8;

  // A code this far outside every eye stands for a clock that matches no point
  localparam int NO_POINT_MISS = -1000;

  // ---------------------------------------------------------------------------
  // Default eyes
  // ---------------------------------------------------------------------------
  // Centres sit a few codes off the team's initial codes. Every eye lies inside
  // 8 to 247, so it keeps 8 codes of drift within the code range. The initial
  // CA and read DQ codes lie inside their eyes, because the entry to
  // command-bus training and the read gate sweep run on them.
  localparam int EYE_CENTRE_INIT[NUM_POINTS][NUM_DLY] = '{
      '{27, 34, 30, 43, 41, 44, 58, 55},
      '{91, 98, 94, 107, 105, 108, 122, 119},
      '{155, 162, 158, 171, 169, 172, 186, 183},
      '{219, 226, 222, 235, 233, 233, 235, 236}
  };

  localparam int EYE_HALF_INIT[NUM_POINTS][NUM_DLY] = '{
      '{8, 6, 6, 5, 8, 6, 6, 5},
      '{10, 8, 8, 7, 10, 8, 8, 7},
      '{12, 10, 10, 9, 12, 10, 10, 9},
      '{14, 12, 12, 11, 14, 12, 12, 11}
  };

  // Oscillator count per point and lane at zero drift, and its slope
  localparam int OSC_BASE_INIT[NUM_POINTS][NUM_LANES] = '{
      '{1200, 1232},
      '{1000, 1024},
      '{800, 816},
      '{600, 608}
  };
  localparam real OSC_PER_CODE_INIT = -16.0;

  // Largest drift of the model: a triangle of this amplitude and rate
  localparam real DRIFT_LIMIT = 8.0;
  localparam real DRIFT_RATE_MAX = 0.005;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  bit eyes_on = 1'b0;
  int eye_centre[NUM_POINTS][NUM_DLY] = EYE_CENTRE_INIT;
  int eye_half[NUM_POINTS][NUM_DLY] = EYE_HALF_INIT;
  real drift_scale[NUM_KINDS] = '{0.0, 1.0, 1.0, 1.0};
  int gate_late_first = 1;
  int gate_late_codes = 4;
  int osc_base[NUM_POINTS][NUM_LANES] = OSC_BASE_INIT;
  real osc_per_code = OSC_PER_CODE_INIT;

  function automatic void set_eyes(bit enable);
    eyes_on = enable;
  endfunction

  function automatic void set_eye(int point, int index, int centre, int half_width);
    eye_centre[point][index] = centre;
    eye_half[point][index]   = half_width;
  endfunction

  // Drift factor of write DQ, read DQ or read gate. CA never drifts.
  function automatic void set_drift_scale(int kind, real scale);
    if (kind != DLY_CA) drift_scale[kind] = scale;
  endfunction

  // A gate code n codes above its eye delays its lane by
  // first + (n - 1) / codes_per_phase phases
  function automatic void set_gate_late(int first_phases, int codes_per_phase);
    gate_late_first = first_phases;
    gate_late_codes = (codes_per_phase < 1) ? 1 : codes_per_phase;
  endfunction

  // Count at zero drift, and counts per code of write DQ drift
  function automatic void set_osc(int point, int lane, int base, real per_code);
    osc_base[point][lane] = base;
    osc_per_code          = per_code;
  endfunction

  function automatic real now_ps();
    return $realtime / 1ps;
  endfunction

  // ---------------------------------------------------------------------------
  // Drift profile
  // ---------------------------------------------------------------------------
  typedef struct {
    real length_ps;
    real rate;
  } segment_t;

  segment_t profile                [$];
  real      profile_start_ps = 0.0;
  real      drift_origin = 0.0;
  bit       profile_repeat = 1'b0;

  // Starts a new profile now, with the drift at value
  function automatic void drift_clear(real value = 0.0);
    profile.delete();
    profile_start_ps = now_ps();
    drift_origin     = value;
    profile_repeat   = 1'b0;
  endfunction

  // Appends a segment of a length in ns at a rate in codes per us. A rate of
  // zero holds the drift.
  function automatic void drift_segment(real length_ns, real codes_per_us);
    segment_t segment;
    segment.length_ps = length_ns * 1000.0;
    segment.rate      = codes_per_us;
    profile.push_back(segment);
  endfunction

  // Without repeat the drift holds after the last segment
  function automatic void drift_repeat(bit enable);
    profile_repeat = enable;
  endfunction

  function automatic void drift_largest();
    real quarter_ns;
    quarter_ns = DRIFT_LIMIT / DRIFT_RATE_MAX * 1000.0;
    drift_clear(0.0);
    drift_segment(quarter_ns, DRIFT_RATE_MAX);
    drift_segment(2.0 * quarter_ns, -DRIFT_RATE_MAX);
    drift_segment(quarter_ns, DRIFT_RATE_MAX);
    drift_repeat(1'b1);
  endfunction

  function automatic real drift_at(real at_ps);
    real drift;
    real elapsed;
    real cycle_ps;
    real cycle_codes;
    real turns;
    drift   = drift_origin;
    elapsed = at_ps - profile_start_ps;
    if (elapsed <= 0.0 || profile.size() == 0) return drift;

    // Whole turns of a repeating profile
    if (profile_repeat) begin
      cycle_ps    = 0.0;
      cycle_codes = 0.0;
      foreach (profile[i]) begin
        cycle_ps += profile[i].length_ps;
        cycle_codes += profile[i].rate * profile[i].length_ps / 1.0e6;
      end
      if (cycle_ps > 0.0) begin
        turns = $floor(elapsed / cycle_ps);
        drift += turns * cycle_codes;
        elapsed -= turns * cycle_ps;
      end
    end

    foreach (profile[i]) begin
      if (elapsed <= profile[i].length_ps) return drift + profile[i].rate * elapsed / 1.0e6;
      drift += profile[i].rate * profile[i].length_ps / 1.0e6;
      elapsed -= profile[i].length_ps;
    end
    return drift;
  endfunction

  function automatic real drift_now();
    return drift_at(now_ps());
  endfunction

  // ---------------------------------------------------------------------------
  // Eyes
  // ---------------------------------------------------------------------------
  function automatic real centre_at(int point, int index, real at_ps);
    return real'(eye_centre[point][index]) + drift_scale[index%4] * drift_at(at_ps);
  endfunction

  function automatic real centre_now(int point, int index);
    return centre_at(point, index, now_ps());
  endfunction

  // Codes by which a code lies outside its eye: 0 inside, negative below and
  // positive above
  function automatic int eye_miss(int point, int index, int code);
    real centre;
    real low;
    real high;
    if (point < 0) return NO_POINT_MISS;
    centre = centre_now(point, index);
    low    = centre - real'(eye_half[point][index]);
    high   = centre + real'(eye_half[point][index]);
    if (real'(code) < low) return -int'($ceil(low - real'(code)));
    if (real'(code) > high) return int'($ceil(real'(code) - high));
    return 0;
  endfunction

  // Phases by which a lane is late, -1 when its data is lost
  function automatic int gate_shift(int miss);
    if (miss < 0) return -1;
    if (miss == 0) return 0;
    return gate_late_first + (miss - 1) / gate_late_codes;
  endfunction

  function automatic string kind_name(int index);
    case (index % 4)
      DLY_CA:  return "CA";
      DLY_WDQ: return "write DQ";
      DLY_RDQ: return "read DQ";
      default: return "read gate";
    endcase
  endfunction

  function automatic string eye_text(int point, int index);
    if (point < 0) return "no point runs";
    return $sformatf(
        "eye %0.1f +- %0d at point %0d", centre_now(point, index), eye_half[point][index], point
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Error counts
  // ---------------------------------------------------------------------------
  int unsigned eye_errors[NUM_KINDS] = '{0, 0, 0, 0};

  function automatic void count_error(int index);
    eye_errors[index%4]++;
  endfunction

  // Transfers of the controller that met a code outside its eye, of one kind
  // or of all kinds with -1
  function automatic int unsigned eye_error_count(int kind = -1);
    int unsigned total;
    if (kind >= 0) return eye_errors[kind];
    total = 0;
    foreach (eye_errors[k]) total += eye_errors[k];
    return total;
  endfunction

  function automatic void clear_eye_errors();
    foreach (eye_errors[k]) eye_errors[k] = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Training data
  // ---------------------------------------------------------------------------
  logic [PHASE_DATA_W-1:0] fifo        [BURST_PHASES];
  real                     osc_stop_ps;
  int                      osc_point;
  bit                      osc_started;

  function automatic void clear_state();
    foreach (fifo[k]) fifo[k] = '0;
    osc_stop_ps = 0.0;
    osc_point   = -1;
    osc_started = 1'b0;
  endfunction

  initial clear_state();

  function automatic lx_tb_mpc_e mpc_function(logic [MR_W-1:0] operand);
    case (operand)
      MPC_OP_RDC: return MPC_FN_RDC;
      MPC_OP_WFF: return MPC_FN_WFF;
      MPC_OP_RFF: return MPC_FN_RFF;
      MPC_OP_OSC: return MPC_FN_OSC;
      default:    return MPC_FN_NONE;
    endcase
  endfunction

  function automatic void fifo_put(int phase, logic [PHASE_DATA_W-1:0] data);
    fifo[phase] = data;
  endfunction

  function automatic logic [PHASE_DATA_W-1:0] fifo_get(int phase);
    return fifo[phase];
  endfunction

  // Phase k of the read DQ calibration burst, from the pattern registers
  function automatic logic [PHASE_DATA_W-1:0] rdc_phase(int k, logic [15:0] levels,
                                                        logic [NUM_LANES-1:0][7:0] invert);
    logic [PHASE_DATA_W-1:0] data;
    int                      beat;
    for (int half = 0; half < 2; half++) begin
      beat = 2 * k + half;
      for (int lane = 0; lane < NUM_LANES; lane++)
      data[16*half+8*lane+:8] = {8{levels[beat]}} ^ invert[lane];
    end
    return data;
  endfunction

  // Phase k of a CBT echo. Bits that carry no pattern are driven high, and a
  // lane whose CA code is outside its eye echoes the inverted pattern.
  function automatic logic [PHASE_DATA_W-1:0] echo_phase(int k, logic [5:0] pattern,
                                                         logic [NUM_LANES-1:0] flip);
    logic [PHASE_DATA_W-1:0] data;
    data = '1;
    if (k != 0) return data;
    for (int lane = 0; lane < NUM_LANES; lane++) data[8*lane+:6] = pattern ^ {6{flip[lane]}};
    return data;
  endfunction

  // The count is taken from the write DQ drift at the end of the run
  function automatic void osc_start(int point, real stop_ps);
    osc_point   = point;
    osc_stop_ps = stop_ps;
    osc_started = 1'b1;
  endfunction

  function automatic logic [15:0] osc_count(int lane);
    real count;
    if (osc_point < 0) return 16'h0000;
    count = real'(osc_base[osc_point][lane]) +
        osc_per_code * drift_scale[DLY_WDQ] * drift_at(osc_stop_ps);
    if (count < 0.0) return 16'h0000;
    if (count > 65535.0) return 16'hffff;
    return 16'(int'(count));
  endfunction

endmodule
