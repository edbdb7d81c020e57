// Radio outside the block: PA subarray, far-field combiner, coupler network, observation ADC
/* verilator lint_off DECLFILENAME */
package lbg_tb_plant_pkg;
  import lbg_pkg::*;

  localparam int unsigned PlantBeatWidth = IqWidth * Lanes;

  // Array of 8 x 8 elements at half a wavelength, one 4 x 4 quadrant per coupler port
  localparam int unsigned Rows = 8;
  localparam int unsigned Columns = 8;
  localparam int unsigned Elements = Rows * Columns;
  localparam int unsigned Ports = 4;
  localparam int unsigned PhaseBits = 6;
  localparam int unsigned MaxBeams = 32;

  // Memory-polynomial PA of orders 1, 3 and 5, taps one DPD sample (two plant samples) apart
  localparam int unsigned PaOrders = 3;
  localparam int unsigned PaMemory = 3;
  localparam int unsigned PaTerms = PaOrders * PaMemory;
  localparam int unsigned Oversample = 2;
  localparam int unsigned TapSpan = Oversample * (PaMemory - 1);

  localparam real Pi = 3.14159265358979323846;
  localparam real FullScale = 32768.0;
  localparam real Drive = 1.8;

  // Spreads of the elements
  localparam real GainSpreadDb = 1.0;
  localparam real PhaseSpreadDeg = 10.0;
  localparam real NonlinearSpread = 0.15;
  localparam real NonlinearPhaseDeg = 8.0;
  localparam real MemorySpread = 0.2;
  localparam real LoadPull = 0.06;
  localparam real ShifterGainDb[2] = '{0.8, 0.3};
  localparam real ShifterSpreadDb = 0.2;
  localparam real ElementPhaseErrorDeg = 5.0;
  localparam real TaperDb = 4.0;
  localparam real PatternExponent = 0.7;

  // Coupler network and observation receiver
  localparam real RoutingGainDb = 0.5;
  localparam real RoutingPhaseDeg = 20.0;
  localparam real CouplingDb = -20.0;
  localparam real CouplingSpreadDb = 2.0;
  localparam real NoiseDbfs = -75.0;

  // Half-band resampling filter at the plant rate, and the window of the loop's fractional
  // delay
  localparam int unsigned ResampleTaps = 95;
  localparam int unsigned ResampleCentre = ResampleTaps / 2;
  localparam int unsigned ResampleHalf = ResampleCentre + 1;
  localparam real ResampleBeta = 8.0;
  localparam int unsigned DelayHalfWidth = 64;
  localparam int unsigned DelayTaps = 2 * DelayHalfWidth;
  localparam real DelayBeta = 11.0;

  // Ring buffers, powers of two
  localparam int unsigned DriveRing = 64;
  localparam int unsigned PlantRing = 128;
  localparam int unsigned PortRing = 512;

  // The causal interpolator and decimator each delay by ResampleCentre plant samples, so the
  // decimated signals come out exactly ResampleCentre DPD samples late.
  localparam int unsigned FilterDelay = ResampleCentre;

  // Loop delay beyond the obs source's DELAY clocks, in DPD samples, per chain
  localparam real LoopDelayLarge[4] = '{181.5, 181.3, 181.7, 181.15};
  localparam real LoopDelaySmall = 117.5;
  localparam real LoopDelayMin = real'(FilterDelay + DelayHalfWidth - 1);
  localparam real LoopDelayMax = real'(PortRing - DelayHalfWidth - 2);

  // Nominal PA, scale and phase per order and memory tap
  localparam real PaNominalScale[PaOrders][PaMemory] = '{
      '{1.0, 0.025, 0.01},
      '{-0.22, 0.07, -0.025},
      '{-0.05, 0.015, 0.0}
  };
  localparam real PaNominalPhase[PaOrders][PaMemory] = '{
      '{0.0, -0.6, 2.1},
      '{0.7, 1.2, -0.4},
      '{1.0, -0.7, 0.0}
  };

  // Common analog chain after the DAC, at the plant rate, scale and phase
  localparam real AnalogTapScale[3] = '{1.0, 0.05, -0.015};
  localparam real AnalogTapPhase[3] = '{0.0, -0.4, 0.0};

  // Beam directions (azimuth, elevation) in degrees, kept within 22 degrees of broadside
  localparam real DirectionAzimuth[8] = '{22.0, -14.0, 8.0, -20.0, 12.0, -6.0, 17.0, -10.0};
  localparam real DirectionElevation[8] = '{6.0, -9.0, 16.0, 3.0, -13.0, 19.0, -5.0, 11.0};

  // Random streams of one plant
  localparam longint unsigned StreamParameters = 64'h5eed;
  localparam longint unsigned StreamNoise = 64'h0ad0;

  typedef struct {
    real re;
    real im;
  } cplx_t;

  function automatic cplx_t polar(real magnitude, real phase);
    cplx_t value;
    value.re = magnitude * $cos(phase);
    value.im = magnitude * $sin(phase);
    return value;
  endfunction

  function automatic cplx_t cmul(cplx_t a, cplx_t b);
    cplx_t value;
    value.re = a.re * b.re - a.im * b.im;
    value.im = a.re * b.im + a.im * b.re;
    return value;
  endfunction

  function automatic cplx_t cdiv(cplx_t a, cplx_t b);
    cplx_t value;
    real   norm;
    norm = b.re * b.re + b.im * b.im;
    value.re = (a.re * b.re + a.im * b.im) / norm;
    value.im = (a.im * b.re - a.re * b.im) / norm;
    return value;
  endfunction

  function automatic real radians(real degrees);
    return degrees * Pi / 180.0;
  endfunction

  function automatic real from_db(real db);
    return $pow(10.0, db / 20.0);
  endfunction

  function automatic real sinc(real x);
    if (x == 0.0) return 1.0;
    return $sin(Pi * x) / (Pi * x);
  endfunction

  // Modified Bessel function of the first kind, order 0, by its power series
  function automatic real bessel_i0(real x);
    real term;
    real sum;
    term = 1.0;
    sum  = 1.0;
    for (int k = 1; k < 200; k++) begin
      term = term * (x / (2.0 * k)) * (x / (2.0 * k));
      sum += term;
      if (term < 1.0e-18 * sum) break;
    end
    return sum;
  endfunction

  // Small deterministic generator (splitmix64) with Box-Muller normals, so nothing depends on
  // the simulator's own random sequence
  class lbg_plant_random;
    longint unsigned state;
    bit has_spare;
    real spare;

    function new(int unsigned seed, int unsigned chain_index, longint unsigned stream);
      state = {32'(seed), 32'(chain_index)} ^ (stream * 64'h9e3779b97f4a7c15);
      has_spare = 1'b0;
      spare = 0.0;
      void'(next());
    endfunction

    function longint unsigned next();
      longint unsigned z;
      state += 64'h9e3779b97f4a7c15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hbf58476d1ce4e5b9;
      z = (z ^ (z >> 27)) * 64'h94d049bb133111eb;
      return z ^ (z >> 31);
    endfunction

    // Uniform in [0, 1) with 53 bits
    function real unit();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction

    function real uniform(real low, real high);
      return low + (high - low) * unit();
    endfunction

    function real spread(real half_width);
      return uniform(-half_width, half_width);
    endfunction

    function real normal();
      real radius;
      real angle;
      if (has_spare) begin
        has_spare = 1'b0;
        return spare;
      end
      radius = $sqrt(-2.0 * $ln(1.0 - unit()));
      angle = 2.0 * Pi * unit();
      spare = radius * $sin(angle);
      has_spare = 1'b1;
      return radius * $cos(angle);
    endfunction
  endclass

  // Messages the testbench log takes over, because this package cannot see it
  class lbg_plant_log;
    static string errors[$];

    static function void error(string message);
      errors.push_back(message);
    endfunction
  endclass

  class lbg_plant;
    int unsigned chain;
    int unsigned seed;

    // Drawn parameters
    real gain_db[Elements];
    real phase_deg[Elements];
    real nonlinear_spread[PaOrders][Elements];
    real nonlinear_phase_deg[PaOrders][Elements];
    real memory_spread[PaOrders][Elements][PaMemory];
    real element_phase_deg[Elements];
    real shifter_spread_db[Elements];
    real routing_gain_db[Elements];
    real routing_phase_deg[Elements];
    real coupling_gain_db[Ports];
    real coupling_phase[Ports];
    real path_magnitude[Ports][3];
    real path_phase[Ports][3];

    // Derived element and network constants
    int unsigned row_of[Elements];
    int unsigned column_of[Elements];
    int unsigned port_of[Elements];
    cplx_t pa[Elements][PaOrders][PaMemory];
    cplx_t element_error[Elements];
    cplx_t routing[Elements];
    cplx_t coupling[Ports];
    real path_re[Ports][3];
    real path_im[Ports][3];

    // Per-beam steering and far-field response, and their sums over the elements
    bit prepared[MaxBeams];
    cplx_t steer_term[MaxBeams][Elements][PaOrders];
    cplx_t coefficient[MaxBeams][Elements][PaTerms];
    cplx_t response[MaxBeams][Elements];
    real main_re[MaxBeams][PaTerms];
    real main_im[MaxBeams][PaTerms];
    real port_re[MaxBeams][Ports][PaTerms];
    real port_im[MaxBeams][Ports][PaTerms];
    real mixed_main_re[PaTerms];
    real mixed_main_im[PaTerms];
    real mixed_port_re[Ports][PaTerms];
    real mixed_port_im[Ports][PaTerms];

    // Filters
    real resample[ResampleTaps];
    real interp_tap[ResampleHalf];
    real interp_centre;
    real analog_tap_re[3];
    real analog_tap_im[3];
    real delay_tap[DelayTaps];
    int delay_first_lag;
    real loop_delay_samples;

    // Streaming state
    longint unsigned samples;
    longint causal_index;
    real drive_re[DriveRing];
    real drive_im[DriveRing];
    real analog_in_re[3];
    real analog_in_im[3];
    real term_re[TapSpan+1][PaOrders];
    real term_im[TapSpan+1][PaOrders];
    int unsigned beam_history[TapSpan+1];
    real lobe_re[PlantRing];
    real lobe_im[PlantRing];
    real summed_re[Ports][PlantRing];
    real summed_im[Ports][PlantRing];
    real decimated_re[Ports][3];
    real decimated_im[Ports][3];
    real port_signal_re[Ports][PortRing];
    real port_signal_im[Ports][PortRing];
    longint unsigned switch_start[$];
    int unsigned switch_beam[$];
    int unsigned pointed;
    int unsigned active_beam;
    bit following;
    int unsigned sample_beam[PortRing];

    // Observation receiver
    int unsigned port_selected;
    real receiver_gain[int unsigned];
    real noise_sigma;
    lbg_plant_random noise;

    // Main-lobe history and records
    bit history_on;
    longint unsigned history_begin;
    real history_re[$];
    real history_im[$];
    int record_fd;
    longint record_from;
    int port_fd;
    int adc_fd;
    longint probe_from;
    int measure_fd;
    longint unsigned measure_first[$];
    longint unsigned measure_last[$];

    function new(int unsigned chain_index, int unsigned seed);
      this.chain = chain_index;
      this.seed  = seed;
      draw();
      derive();
      design_filters();
      noise = new(seed, chain_index, StreamNoise);
      noise_sigma = FullScale * from_db(NoiseDbfs) / $sqrt(2.0);
      set_loop_delay(SmallBuild ? LoopDelaySmall : LoopDelayLarge[chain_index%4]);
      samples = 0;
      causal_index = 0;
      pointed = 0;
      active_beam = 0;
      port_selected = 0;
      history_on = 1'b0;
      history_begin = 0;
      record_fd = 0;
      port_fd = 0;
      adc_fd = 0;
      measure_fd = 0;
      following = 1'b0;
      clear();
      prepare(0);
    endfunction

    // Filter histories start from zero, as the Python plant's do
    function void clear();
      foreach (prepared[b]) prepared[b] = 1'b0;
      foreach (beam_history[k]) beam_history[k] = 0;
      foreach (sample_beam[k]) sample_beam[k] = 0;
      foreach (drive_re[k]) begin
        drive_re[k] = 0.0;
        drive_im[k] = 0.0;
      end
      foreach (analog_in_re[k]) begin
        analog_in_re[k] = 0.0;
        analog_in_im[k] = 0.0;
      end
      foreach (term_re[t, p]) begin
        term_re[t][p] = 0.0;
        term_im[t][p] = 0.0;
      end
      foreach (lobe_re[k]) begin
        lobe_re[k] = 0.0;
        lobe_im[k] = 0.0;
      end
      foreach (summed_re[q, k]) begin
        summed_re[q][k] = 0.0;
        summed_im[q][k] = 0.0;
      end
      foreach (decimated_re[q, k]) begin
        decimated_re[q][k] = 0.0;
        decimated_im[q][k] = 0.0;
      end
      foreach (port_signal_re[q, k]) begin
        port_signal_re[q][k] = 0.0;
        port_signal_im[q][k] = 0.0;
      end
    endfunction

    // Parameter draws, in the order of the Python plant
    function void draw();
      lbg_plant_random random;
      random = new(seed, chain, StreamParameters);
      foreach (gain_db[k]) gain_db[k] = random.spread(GainSpreadDb);
      foreach (phase_deg[k]) phase_deg[k] = random.spread(PhaseSpreadDeg);
      for (int p = 1; p < PaOrders; p++) begin
        for (int k = 0; k < Elements; k++) nonlinear_spread[p][k] = random.spread(NonlinearSpread);
        for (int k = 0; k < Elements; k++)
        nonlinear_phase_deg[p][k] = random.spread(NonlinearPhaseDeg);
        for (int k = 0; k < Elements; k++) begin
          memory_spread[p][k][0] = 0.0;
          for (int m = 1; m < PaMemory; m++) memory_spread[p][k][m] = random.spread(MemorySpread);
        end
      end
      foreach (element_phase_deg[k]) element_phase_deg[k] = random.spread(ElementPhaseErrorDeg);
      foreach (shifter_spread_db[k]) shifter_spread_db[k] = random.spread(ShifterSpreadDb);
      foreach (routing_gain_db[k]) routing_gain_db[k] = random.spread(RoutingGainDb);
      foreach (routing_phase_deg[k]) routing_phase_deg[k] = random.spread(RoutingPhaseDeg);
      foreach (coupling_gain_db[q]) coupling_gain_db[q] = random.spread(CouplingSpreadDb);
      foreach (coupling_phase[q]) coupling_phase[q] = random.uniform(0.0, 2.0 * Pi);
      for (int q = 0; q < Ports; q++) begin
        path_magnitude[q][0] = 1.0;
        path_phase[q][0] = 0.0;
        path_magnitude[q][1] = random.uniform(0.05, 0.12);
        path_phase[q][1] = random.uniform(0.0, 2.0 * Pi);
        path_magnitude[q][2] = random.uniform(0.01, 0.03);
        path_phase[q][2] = random.uniform(0.0, 2.0 * Pi);
      end
    endfunction

    function void derive();
      cplx_t element_gain;
      cplx_t nominal;
      cplx_t spread;
      for (int k = 0; k < Elements; k++) begin
        row_of[k] = k / Columns;
        column_of[k] = k % Columns;
        port_of[k] = 2 * (row_of[k] / 4) + column_of[k] / 4;
        element_gain = polar(from_db(gain_db[k]), radians(phase_deg[k]));
        for (int p = 0; p < PaOrders; p++) begin
          spread = polar(1.0, 0.0);
          if (p > 0)
            spread = polar(1.0 + nonlinear_spread[p][k], radians(nonlinear_phase_deg[p][k]));
          for (int m = 0; m < PaMemory; m++) begin
            nominal = polar(PaNominalScale[p][m], PaNominalPhase[p][m]);
            if (p > 0) begin
              nominal.re *= 1.0 + memory_spread[p][k][m];
              nominal.im *= 1.0 + memory_spread[p][k][m];
              nominal = cmul(nominal, spread);
            end
            pa[k][p][m] = cmul(nominal, element_gain);
          end
        end
        element_error[k] = polar(1.0, radians(element_phase_deg[k]));
        routing[k] = polar(from_db(routing_gain_db[k]), radians(routing_phase_deg[k]));
      end
      for (int q = 0; q < Ports; q++) begin
        coupling[q] = polar(from_db(CouplingDb + coupling_gain_db[q]), coupling_phase[q]);
        for (int t = 0; t < 3; t++) begin
          path_re[q][t] = path_magnitude[q][t] * $cos(path_phase[q][t]);
          path_im[q][t] = path_magnitude[q][t] * $sin(path_phase[q][t]);
        end
      end
    endfunction

    function void design_filters();
      real window;
      real position;
      real sum;
      sum = 0.0;
      for (int t = 0; t < ResampleTaps; t++) begin
        position = real'(t - int'(ResampleCentre)) / real'(ResampleCentre);
        window = bessel_i0(ResampleBeta * $sqrt(1.0 - position * position)) /
            bessel_i0(ResampleBeta);
        resample[t] = 0.5 * sinc(real'(t - int'(ResampleCentre)) / 2.0) * window;
        sum += resample[t];
      end
      foreach (resample[t]) resample[t] /= sum;

      // The even phase of the half-band is a pure delay, so only odd offsets and the centre
      // are used. The dropped taps are rounding residue near 1e-17.
      for (int i = 0; i < ResampleHalf; i++) interp_tap[i] = 2.0 * resample[2*i];
      interp_centre = 2.0 * resample[ResampleCentre];
      for (int t = 0; t < 3; t++) begin
        analog_tap_re[t] = AnalogTapScale[t] * $cos(AnalogTapPhase[t]);
        analog_tap_im[t] = AnalogTapScale[t] * $sin(AnalogTapPhase[t]);
      end
    endfunction

    // Loop delay of the port in DPD samples, before the testbench's own DELAY clocks
    function void set_loop_delay(real delay);
      real offset;
      real position;
      if (delay < LoopDelayMin || delay > LoopDelayMax) begin
        lbg_plant_log::error(
            $sformatf(
            "plant %0d: loop delay %f outside %f to %f", chain, delay, LoopDelayMin, LoopDelayMax));
        return;
      end
      loop_delay_samples = delay;
      delay_first_lag = $rtoi($floor(delay)) - int'(DelayHalfWidth) + 1;
      for (int t = 0; t < DelayTaps; t++) begin
        offset   = real'(delay_first_lag + t) - delay;
        position = offset / real'(DelayHalfWidth + 1);
        if (position > 1.0) position = 1.0;
        if (position < -1.0) position = -1.0;
        delay_tap[t] = sinc(offset) * bessel_i0(DelayBeta * $sqrt(1.0 - position * position)) /
            bessel_i0(DelayBeta);
      end
    endfunction

    function real loop_delay();
      return loop_delay_samples;
    endfunction

    // Steering of one beam and the element sums it gives
    function void prepare(int unsigned beam);
      real azimuth;
      real elevation;
      real u_x;
      real u_y;
      real pattern;
      real geometric;
      real wrapped;
      real step;
      real phase;
      real shifter_db;
      real radius;
      real radius_max;
      real taper;
      real magnitude;
      int state;
      cplx_t steering[Elements];
      cplx_t pull;
      cplx_t load;
      cplx_t product;
      cplx_t one;
      int neighbour_row;
      int neighbour_column;
      if (prepared[beam]) return;

      azimuth = radians(DirectionAzimuth[(beam+3*chain)%8]);
      elevation = radians(DirectionElevation[(beam+3*chain)%8]);
      u_x = $sin(azimuth) * $cos(elevation);
      u_y = $sin(elevation);
      pattern = $pow($cos(azimuth) * $cos(elevation), PatternExponent);
      step = 2.0 * Pi / real'(1 << PhaseBits);
      radius_max = $sqrt(2.0) * real'(Rows - 1) / 2.0;
      for (int k = 0; k < Elements; k++) begin
        geometric = Pi * (real'(column_of[k]) * u_x + real'(row_of[k]) * u_y);
        response[beam][k] = cmul(polar(pattern, geometric), element_error[k]);

        // 6-bit phase shifter with its gain error over the states
        wrapped = -geometric - 2.0 * Pi * $floor(-geometric / (2.0 * Pi));
        state = $rtoi($floor(wrapped / step + 0.5)) % (1 << PhaseBits);
        phase = real'(state) * step;
        shifter_db = ShifterGainDb[0] * $cos(phase + 0.7) +
            ShifterGainDb[1] * $cos(2.0 * phase - 1.9) + shifter_spread_db[k];

        // Amplitude taper of the odd beams
        radius = $sqrt((real'(row_of[k]) - real'(Rows - 1) / 2.0) ** 2
                       + (real'(column_of[k]) - real'(Columns - 1) / 2.0) ** 2);
        taper = from_db(-real'(beam % 2) * TaperDb * (radius / radius_max) ** 2);
        steering[k] = polar(taper * from_db(shifter_db), phase);
      end

      one = polar(1.0, 0.0);
      for (int k = 0; k < Elements; k++) begin
        // Load pull from the four neighbours' coupled waves
        pull.re = 0.0;
        pull.im = 0.0;
        for (int d = 0; d < 4; d++) begin
          neighbour_row = int'(row_of[k]) + (d == 2 ? 1 : d == 3 ? -1 : 0);
          neighbour_column = int'(column_of[k]) + (d == 0 ? 1 : d == 1 ? -1 : 0);
          if (neighbour_row >= 0 && neighbour_row < Rows && neighbour_column >= 0
              && neighbour_column < Columns) begin
            product = cdiv(steering[neighbour_row*Columns+neighbour_column], steering[k]);
            pull.re += product.re;
            pull.im += product.im;
          end
        end
        load.re   = 1.0 + LoadPull * pull.re;
        load.im   = LoadPull * pull.im;

        magnitude = $sqrt(steering[k].re ** 2 + steering[k].im ** 2);
        for (int p = 0; p < PaOrders; p++) begin
          steer_term[beam][k][p].re = steering[k].re * magnitude ** (2 * p);
          steer_term[beam][k][p].im = steering[k].im * magnitude ** (2 * p);
          for (int m = 0; m < PaMemory; m++) begin
            coefficient[beam][k][p*PaMemory+m] = cmul(pa[k][p][m], p > 0 ? load : one);
          end
        end
      end

      combine(beam, '{beam, beam, beam});
      main_re[beam]  = mixed_main_re;
      main_im[beam]  = mixed_main_im;
      port_re[beam]  = mixed_port_re;
      port_im[beam]  = mixed_port_im;
      prepared[beam] = 1'b1;
    endfunction

    // Sums over the elements of far-field response, PA coefficient and steering, with the
    // steering of each memory tap taken from the beam its sample was sent under. Steering is a
    // fixed complex gain per element, so every PA term of an element is its steering term
    // times the same term of the common drive, and the 64 PAs reduce to these sums exactly.
    function void combine(int unsigned beam, int unsigned tap_beam[PaMemory]);
      cplx_t term;
      cplx_t lobe;
      cplx_t network;
      for (int i = 0; i < PaTerms; i++) begin
        mixed_main_re[i] = 0.0;
        mixed_main_im[i] = 0.0;
        for (int q = 0; q < Ports; q++) begin
          mixed_port_re[q][i] = 0.0;
          mixed_port_im[q][i] = 0.0;
        end
      end
      for (int k = 0; k < Elements; k++) begin
        network = cmul(coupling[port_of[k]], routing[k]);
        for (int p = 0; p < PaOrders; p++) begin
          for (int m = 0; m < PaMemory; m++) begin
            term = cmul(coefficient[beam][k][p*PaMemory+m], steer_term[tap_beam[m]][k][p]);
            lobe = cmul(response[beam][k], term);
            mixed_main_re[p*PaMemory+m] += lobe.re / real'(Elements);
            mixed_main_im[p*PaMemory+m] += lobe.im / real'(Elements);
            term = cmul(network, term);
            mixed_port_re[port_of[k]][p*PaMemory+m] += term.re;
            mixed_port_im[port_of[k]][p*PaMemory+m] += term.im;
          end
        end
      end
    endfunction

    // Steering of a beam, from the next transmitted beat on
    function void point(int unsigned beam);
      if (beam >= MaxBeams) begin
        lbg_plant_log::error($sformatf("plant %0d: beam %0d out of range", chain, beam));
        return;
      end
      if (following) begin
        lbg_plant_log::error($sformatf("plant %0d: pointed while it follows the schedule", chain));
        return;
      end
      prepare(beam);
      pointed = beam;
      if (port_fd != 0) $fdisplay(port_fd, "# point %0d %0d", beam, samples);
      switch_start.push_back(Oversample * samples);
      switch_beam.push_back(beam);
    endfunction

    // From now on the phase shifters take each beam command of the chain from its start sample
    // on, which needs the plant's sample count to be the chain's sample number. Commands for TX
    // off or an invalid beam leave the steering as it is.
    function void follow_schedule();
      if (samples != 0)
        lbg_plant_log::error($sformatf(
                             "plant %0d: follows the schedule after %0d samples", chain, samples));
      following = 1'b1;
    endfunction

    function void command(longint unsigned start, int unsigned beam);
      if (!following || beam >= NumBeams) return;
      if (start < samples || (switch_start.size() > 0
                              && Oversample * start < switch_start[switch_start.size()-1])) begin
        lbg_plant_log::error($sformatf(
                             "plant %0d: command for beam %0d at %0d arrives at sample %0d",
                             chain,
                             beam,
                             start,
                             samples
                             ));
        return;
      end
      prepare(beam);
      pointed = beam;
      switch_start.push_back(Oversample * start);
      switch_beam.push_back(beam);
    endfunction

    // One DAC beat, lane 0 in the low bits, I in the low half of a lane
    function void transmit(logic [PlantBeatWidth-1:0] beat);
      logic signed [SampleWidth-1:0] sample_i;
      logic signed [SampleWidth-1:0] sample_q;
      int unsigned slot;
      real even_re;
      real even_im;
      for (int lane = 0; lane < Lanes; lane++) begin
        sample_i = beat[lane*IqWidth+:SampleWidth];
        sample_q = beat[lane*IqWidth+SampleWidth+:SampleWidth];
        slot = int'(samples % DriveRing);
        drive_re[slot] = real'(sample_i) / FullScale * Drive;
        drive_im[slot] = real'(sample_q) / FullScale * Drive;

        // Interpolation by two, odd taps on the even plant sample and the centre on the odd one
        even_re = 0.0;
        even_im = 0.0;
        for (int i = 0; i < ResampleHalf; i++) begin
          if (longint'(samples) - i >= 0) begin
            even_re += interp_tap[i] * drive_re[(slot-i)%DriveRing];
            even_im += interp_tap[i] * drive_im[(slot-i)%DriveRing];
          end
        end
        plant_sample(even_re, even_im);
        if (samples >= ResampleCentre / 2) begin
          slot = int'((samples - ResampleCentre / 2) % DriveRing);
          plant_sample(interp_centre * drive_re[slot], interp_centre * drive_im[slot]);
        end else begin
          plant_sample(0.0, 0.0);
        end
        samples++;
      end
    endfunction

    // One plant-rate sample of the interpolated DAC signal, aligned index causal_index - 47
    function void plant_sample(real interp_re, real interp_im);
      longint aligned;
      real drive_now_re;
      real drive_now_im;
      real power;
      real lobe_now_re;
      real lobe_now_im;
      real summed_now_re[Ports];
      real summed_now_im[Ports];
      int unsigned slot;
      int unsigned tap_beam[PaMemory];
      bit mixed;

      aligned = causal_index - longint'(ResampleCentre);
      causal_index++;
      if (aligned < 0) return;

      // Beam of this sample
      while (switch_start.size() > 0 && longint'(switch_start[0]) <= aligned) begin
        void'(switch_start.pop_front());
        active_beam = switch_beam.pop_front();
      end
      for (int t = TapSpan; t > 0; t--) beam_history[t] = beam_history[t-1];
      beam_history[0] = active_beam;
      if (aligned % 2 == 0) sample_beam[(aligned/2)%PortRing] = active_beam;

      // Common analog taps
      analog_in_re[2] = analog_in_re[1];
      analog_in_im[2] = analog_in_im[1];
      analog_in_re[1] = analog_in_re[0];
      analog_in_im[1] = analog_in_im[0];
      analog_in_re[0] = interp_re;
      analog_in_im[0] = interp_im;
      drive_now_re = 0.0;
      drive_now_im = 0.0;
      for (int t = 0; t < 3; t++) begin
        drive_now_re += analog_tap_re[t] * analog_in_re[t] - analog_tap_im[t] * analog_in_im[t];
        drive_now_im += analog_tap_re[t] * analog_in_im[t] + analog_tap_im[t] * analog_in_re[t];
      end

      // PA terms of the drive, d |d|^(p-1)
      for (int t = TapSpan; t > 0; t--) begin
        term_re[t] = term_re[t-1];
        term_im[t] = term_im[t-1];
      end
      power = drive_now_re * drive_now_re + drive_now_im * drive_now_im;
      term_re[0][0] = drive_now_re;
      term_im[0][0] = drive_now_im;
      term_re[0][1] = drive_now_re * power;
      term_im[0][1] = drive_now_im * power;
      term_re[0][2] = drive_now_re * power * power;
      term_im[0][2] = drive_now_im * power * power;

      // Element sums, mixed only while the PA memory spans a beam switch
      mixed = 1'b0;
      for (int m = 0; m < PaMemory; m++) begin
        tap_beam[m] = beam_history[Oversample*m];
        if (tap_beam[m] != active_beam) mixed = 1'b1;
      end
      if (mixed) begin
        combine(active_beam, tap_beam);
      end else begin
        mixed_main_re = main_re[active_beam];
        mixed_main_im = main_im[active_beam];
        mixed_port_re = port_re[active_beam];
        mixed_port_im = port_im[active_beam];
      end
      lobe_now_re = 0.0;
      lobe_now_im = 0.0;
      foreach (summed_now_re[q]) begin
        summed_now_re[q] = 0.0;
        summed_now_im[q] = 0.0;
      end
      for (int p = 0; p < PaOrders; p++) begin
        for (int m = 0; m < PaMemory; m++) begin
          lobe_now_re += mixed_main_re[p*PaMemory+m] * term_re[Oversample*m][p]
              - mixed_main_im[p*PaMemory+m] * term_im[Oversample*m][p];
          lobe_now_im += mixed_main_re[p*PaMemory+m] * term_im[Oversample*m][p]
              + mixed_main_im[p*PaMemory+m] * term_re[Oversample*m][p];
          for (int q = 0; q < Ports; q++) begin
            summed_now_re[q] += mixed_port_re[q][p*PaMemory+m] * term_re[Oversample*m][p]
                - mixed_port_im[q][p*PaMemory+m] * term_im[Oversample*m][p];
            summed_now_im[q] += mixed_port_re[q][p*PaMemory+m] * term_im[Oversample*m][p]
                + mixed_port_im[q][p*PaMemory+m] * term_re[Oversample*m][p];
          end
        end
      end

      slot = int'(aligned % PlantRing);
      lobe_re[slot] = lobe_now_re;
      lobe_im[slot] = lobe_now_im;
      for (int q = 0; q < Ports; q++) begin
        summed_re[q][slot] = summed_now_re[q];
        summed_im[q][slot] = summed_now_im[q];
      end
      if (record_fd != 0 && aligned >= record_from)
        $fdisplay(
            record_fd,
            "%0d.%0d %.17e %.17e",
            aligned / 2,
            5 * (aligned % 2),
            lobe_now_re,
            lobe_now_im
        );
      if (measure_fd != 0) measure_sample(aligned, lobe_now_re, lobe_now_im);

      // A decimated sample j is complete once aligned sample 2j + 47 is in
      if (aligned >= longint'(ResampleCentre) && (aligned - longint'(ResampleCentre)) % 2 == 0)
        decimate((aligned - longint'(ResampleCentre)) / 2);
    endfunction

    function void filter_at(longint index, ref real ring_re[PlantRing], ref real ring_im[PlantRing],
                            output real out_re, output real out_im);
      int unsigned slot;
      out_re = 0.0;
      out_im = 0.0;
      for (int i = 0; i < ResampleHalf; i++) begin
        if (index + ResampleCentre - 2 * i >= 0) begin
          slot = int'((index + ResampleCentre - 2 * i) % PlantRing);
          out_re += resample[2*i] * ring_re[slot];
          out_im += resample[2*i] * ring_im[slot];
        end
      end
      slot = int'(index % PlantRing);
      out_re += resample[ResampleCentre] * ring_re[slot];
      out_im += resample[ResampleCentre] * ring_im[slot];
    endfunction

    // Decimated main lobe and ports at DPD sample j, through each port's path response
    function void decimate(longint j);
      real lobe_dpd_re;
      real lobe_dpd_im;
      real out_re;
      real out_im;
      int unsigned slot;
      filter_at(2 * j, lobe_re, lobe_im, lobe_dpd_re, lobe_dpd_im);
      if (history_on && j >= longint'(history_begin)) begin
        history_re.push_back(lobe_dpd_re);
        history_im.push_back(lobe_dpd_im);
      end
      slot = int'(j % PortRing);
      for (int q = 0; q < Ports; q++) begin
        decimated_re[q][2] = decimated_re[q][1];
        decimated_im[q][2] = decimated_im[q][1];
        decimated_re[q][1] = decimated_re[q][0];
        decimated_im[q][1] = decimated_im[q][0];
        filter_at(2 * j, summed_re[q], summed_im[q], decimated_re[q][0], decimated_im[q][0]);
        out_re = 0.0;
        out_im = 0.0;
        for (int t = 0; t < 3; t++) begin
          out_re += path_re[q][t] * decimated_re[q][t] - path_im[q][t] * decimated_im[q][t];
          out_im += path_re[q][t] * decimated_im[q][t] + path_im[q][t] * decimated_re[q][t];
        end
        port_signal_re[q][slot] = out_re;
        port_signal_im[q][slot] = out_im;
      end
      if (port_fd != 0 && j >= probe_from) begin
        $fwrite(port_fd, "%0d %.17e %.17e", j, lobe_dpd_re, lobe_dpd_im);
        for (int q = 0; q < Ports; q++)
        $fwrite(port_fd, " %.17e %.17e", port_signal_re[q][slot], port_signal_im[q][slot]);
        $fwrite(port_fd, "\n");
      end
    endfunction

    // Observation switch and receiver gain (ADC LSB per unit of port signal)
    function void select(int unsigned port);
      if (port >= Ports) begin
        lbg_plant_log::error($sformatf("plant %0d: port %0d out of range", chain, port));
        return;
      end
      port_selected = port;
      if (port_fd != 0) $fdisplay(port_fd, "# select %0d %0d", port, samples);
    endfunction

    function int unsigned selected();
      return port_selected;
    endfunction

    function void set_gain(int unsigned beam, int unsigned port, real gain);
      receiver_gain[beam*Ports+port] = gain;
      if (port_fd != 0) $fdisplay(port_fd, "# gain %0d %0d %.17e %0d", beam, port, gain, samples);
    endfunction

    function real gain_of(int unsigned beam, int unsigned port);
      if (receiver_gain.exists(beam * Ports + port)) return receiver_gain[beam*Ports+port];
      return FullScale;
    endfunction

    // ADC beat of the selected port for the latest transmitted beat
    function void receive(output logic [PlantBeatWidth-1:0] data, output bit over_range);
      longint n;
      longint index;
      real analog_re;
      real analog_im;
      real gain;
      int code_i;
      int code_q;
      int unsigned slot;
      data = '0;
      over_range = 1'b0;
      gain = gain_of(pointed, port_selected);
      for (int lane = 0; lane < Lanes; lane++) begin
        n = longint'(samples) - Lanes + lane;

        // Under the schedule the receiver gain is that of the beam the observed sample was
        // sent with, so a capture near a switch never sees the other beam's gain
        index = n - $rtoi($floor(loop_delay_samples));
        if (following && index >= 0)
          gain = gain_of(sample_beam[index%PortRing], port_selected);
        analog_re = 0.0;
        analog_im = 0.0;
        for (int t = 0; t < DelayTaps; t++) begin
          index = n - delay_first_lag - t;
          if (index >= 0) begin
            slot = int'(index % PortRing);
            analog_re += delay_tap[t] * port_signal_re[port_selected][slot];
            analog_im += delay_tap[t] * port_signal_im[port_selected][slot];
          end
        end
        analog_re *= gain;
        analog_im *= gain;
        code_i = adc_code(analog_re + noise_sigma * noise.normal());
        code_q = adc_code(analog_im + noise_sigma * noise.normal());
        if (code_i == -32768 || code_i == 32767 || code_q == -32768 || code_q == 32767)
          over_range = 1'b1;
        data[lane*IqWidth+:IqWidth] = {16'(code_q), 16'(code_i)};
        if (adc_fd != 0 && n >= probe_from)
          $fdisplay(
              adc_fd,
              "%0d %0d %.17e %.17e %.17e %0d %0d",
              n,
              port_selected,
              gain,
              analog_re,
              analog_im,
              code_i,
              code_q
          );
      end
    endfunction

    static function int adc_code(real value);
      real rounded;
      rounded = $floor(value + 0.5);
      if (rounded > 32767.0) return 32767;
      if (rounded < -32768.0) return -32768;
      return $rtoi(rounded);
    endfunction

    // Main lobe at the DPD rate, aligned to the DAC sample index, kept from history_start on
    function void history_start();
      history_on = 1'b1;
      history_begin = samples;
      history_re.delete();
      history_im.delete();
    endfunction

    function void history_stop();
      history_on = 1'b0;
    endfunction

    function longint unsigned history_first();
      return history_begin;
    endfunction

    // DAC sample index one past the last kept sample
    function longint unsigned history_end();
      return history_begin + longint'(history_re.size());
    endfunction

    function void history_sample(longint unsigned index, output real re, output real im);
      re = 0.0;
      im = 0.0;
      if (index < history_begin || index >= history_end()) begin
        lbg_plant_log::error($sformatf(
                             "plant %0d: main-lobe sample %0d not kept (%0d to %0d)",
                             chain,
                             index,
                             history_begin,
                             history_end()
                             ));
        return;
      end
      re = history_re[index-history_begin];
      im = history_im[index-history_begin];
    endfunction

    // Main lobe at the plant rate into a file
    function void record_open(string file_name);
      record_close();
      record_fd = $fopen(file_name, "w");
      if (record_fd == 0)
        lbg_plant_log::error($sformatf("plant %0d: cannot write %s", chain, file_name));
      record_from = Oversample * samples;
    endfunction

    function void record_close();
      if (record_fd != 0) $fclose(record_fd);
      record_fd = 0;
    endfunction

    // Main lobe at the plant rate over DPD sample ranges [first, last), given in order, into
    // one file of fixed-width lines: plant sample index and the IEEE 754 bits of re and im
    function void measure_open(string file_name);
      if (measure_fd != 0) return;
      measure_fd = $fopen(file_name, "w");
      if (measure_fd == 0)
        lbg_plant_log::error($sformatf("plant %0d: cannot write %s", chain, file_name));
    endfunction

    function void measure_range(longint unsigned first, longint unsigned last);
      if (first < samples || (measure_last.size() > 0
                              && first < measure_last[measure_last.size()-1])) begin
        lbg_plant_log::error($sformatf(
                             "plant %0d: record of %0d to %0d given at sample %0d",
                             chain,
                             first,
                             last,
                             samples
                             ));
        return;
      end
      measure_first.push_back(first);
      measure_last.push_back(last);
    endfunction

    function void measure_sample(longint aligned, real re, real im);
      while (measure_last.size() > 0 && aligned >= 2 * longint'(measure_last[0])) begin
        void'(measure_first.pop_front());
        void'(measure_last.pop_front());
      end
      if (measure_first.size() > 0 && aligned >= 2 * longint'(measure_first[0]))
        $fdisplay(measure_fd, "%h %h %h", aligned, $realtobits(re), $realtobits(im));
    endfunction

    function void measure_close();
      if (measure_fd != 0) $fclose(measure_fd);
      measure_fd = 0;
    endfunction

    // Main lobe and ports at the DPD rate, and every ADC sample before and after the noise,
    // from the next beat on
    function void probe_open(string port_file, string adc_file);
      probe_close();
      port_fd = $fopen(port_file, "w");
      adc_fd  = $fopen(adc_file, "w");
      if (port_fd == 0 || adc_fd == 0)
        lbg_plant_log::error($sformatf(
                             "plant %0d: cannot write %s or %s", chain, port_file, adc_file));
      probe_from = samples;
    endfunction

    function void probe_close();
      if (port_fd != 0) $fclose(port_fd);
      if (adc_fd != 0) $fclose(adc_fd);
      port_fd = 0;
      adc_fd  = 0;
    endfunction

    // Every drawn parameter, one per line
    function void save(string file_name);
      int fd;
      fd = $fopen(file_name, "w");
      if (fd == 0) begin
        lbg_plant_log::error($sformatf("plant %0d: cannot write %s", chain, file_name));
        return;
      end
      $fdisplay(fd, "chain %0d", chain);
      $fdisplay(fd, "seed %0d", seed);
      $fdisplay(fd, "loop_delay %.17e", loop_delay_samples);
      for (int k = 0; k < Elements; k++) begin
        $fdisplay(fd, "gain_db %0d %.17e", k, gain_db[k]);
        $fdisplay(fd, "phase_deg %0d %.17e", k, phase_deg[k]);
        for (int p = 1; p < PaOrders; p++) begin
          $fdisplay(fd, "nonlinear_spread %0d %0d %.17e", 2 * p + 1, k, nonlinear_spread[p][k]);
          $fdisplay(fd, "nonlinear_phase_deg %0d %0d %.17e", 2 * p + 1, k,
                    nonlinear_phase_deg[p][k]);
          for (int m = 1; m < PaMemory; m++)
          $fdisplay(fd, "memory_spread %0d %0d %0d %.17e", 2 * p + 1, k, m, memory_spread[p][k][m]);
        end
        $fdisplay(fd, "element_phase_deg %0d %.17e", k, element_phase_deg[k]);
        $fdisplay(fd, "shifter_spread_db %0d %.17e", k, shifter_spread_db[k]);
        $fdisplay(fd, "routing_gain_db %0d %.17e", k, routing_gain_db[k]);
        $fdisplay(fd, "routing_phase_deg %0d %.17e", k, routing_phase_deg[k]);
      end
      for (int q = 0; q < Ports; q++) begin
        $fdisplay(fd, "coupling_gain_db %0d %.17e", q, coupling_gain_db[q]);
        $fdisplay(fd, "coupling_phase %0d %.17e", q, coupling_phase[q]);
        for (int t = 1; t < 3; t++) begin
          $fdisplay(fd, "path_magnitude %0d %0d %.17e", q, t, path_magnitude[q][t]);
          $fdisplay(fd, "path_phase %0d %0d %.17e", q, t, path_phase[q][t]);
        end
      end
      $fclose(fd);
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
