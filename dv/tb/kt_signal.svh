// Input signal after the prescaler, in real time (ps)
class kt_signal;

  real             freq_hz = 10.0e6;
  real             offset = 0.0;
  real             drift = 0.0;
  real             jitter_ps = 0.0;
  real             duty = 0.5;
  real             start_ps = 0.0;
  real             stop_ps = 1.0e30;
  real             resume_ps = 1.0e30;
  longint unsigned key;

  // every skip_every-th pulse (indices skip_every - 1, 2 * skip_every - 1, ...)
  // is missing, both edges of it, and the event counter does not see it
  int unsigned     skip_every = 0;

  localparam real NEVER = 1.0e30;

  function new(longint unsigned key = 1);
    this.key = key;
  endfunction

  // time of phase p without jitter; drift makes the frequency
  // freq_hz * (1 + offset + drift * t)
  function real ideal_time(real phase);
    real c;
    real a;
    real x;
    c = phase / freq_hz;
    a = 1.0 + offset;
    if (drift == 0.0) x = c / a;
    else x = 2.0 * c / (a + $sqrt(a * a + 2.0 * drift * c));
    return start_ps + x * 1.0e12;
  endfunction

  function real phase_at(real t_ps);
    real x;
    x = (t_ps - start_ps) * 1.0e-12;
    return freq_hz * ((1.0 + offset) * x + drift * x * x / 2.0);
  endfunction

  function real edge_phase(longint n, bit fall);
    return real'(n) + (fall ? duty : 0.0);
  endfunction

  function real jitter(longint n, bit fall);
    if (jitter_ps == 0.0) return 0.0;
    return jitter_ps * kt_rng::gauss_of(key ^ (uint64_t'(n) << 1) ^ uint64_t'(fall));
  endfunction

  function real edge_time(longint n, bit fall);
    return ideal_time(edge_phase(n, fall)) + jitter(n, fall);
  endfunction

  function bit skipped(longint n);
    return skip_every != 0 && n % longint'(skip_every) == longint'(skip_every) - 1;
  endfunction

  // skipped pulses among indices [0, n)
  function longint skipped_below(longint n);
    if (skip_every == 0 || n <= 0) return 0;
    return n / longint'(skip_every);
  endfunction

  function bit suppressed(longint n, bit fall);
    real t;
    t = ideal_time(edge_phase(n, fall));
    return t >= stop_ps && t < resume_ps;
  endfunction

  // first edge index at or after phase p, ignoring jitter
  function longint index_at_phase(real phase, bit fall);
    real p;
    p = phase - (fall ? duty : 0.0);
    if (p <= 0.0) return 0;
    return longint'($ceil(p));
  endfunction

  // first edge strictly after t, suppression ignored
  function longint raw_next(real t_ps, bit fall);
    longint n;
    if (t_ps < start_ps) n = 0;
    else begin
      n = index_at_phase(phase_at(t_ps), fall) - 3;
      if (n < 0) n = 0;
    end
    while (edge_time(n, fall) <= t_ps) n++;
    return n;
  endfunction

  // first edge strictly after t, or -1 when the signal never returns
  function longint next_edge(real t_ps, bit fall);
    longint n;
    longint resume_index;
    n = raw_next(t_ps, fall);
    while (suppressed(n, fall) || skipped(n)) begin
      if (suppressed(n, fall)) begin
        if (resume_ps >= NEVER) return -1;
        resume_index = index_at_phase(phase_at(resume_ps), fall);
        if (resume_index > n) n = resume_index;
        while (suppressed(n, fall)) n++;
      end
      while (skipped(n)) n++;
    end
    return n;
  endfunction

  // Rising edges at or before t. Jitter can move edge 0 before start_ps, so
  // an early t is counted edge by edge like any other.
  function longint count_upto(real t_ps);
    longint n;
    longint first_quiet;
    longint first_back;
    longint quiet;
    n = raw_next(t_ps, 1'b0);
    quiet = 0;
    if (stop_ps < NEVER) begin
      first_quiet = index_at_phase(phase_at(stop_ps), 1'b0);
      first_back = (resume_ps >= NEVER) ? n : index_at_phase(phase_at(resume_ps), 1'b0);
      if (first_back > n) first_back = n;
      if (first_back > first_quiet)
        quiet = first_back - first_quiet - (skipped_below(first_back) - skipped_below(first_quiet));
    end
    return n - quiet - skipped_below(n);
  endfunction

  function string describe();
    return $sformatf("%0.6f MHz offset %0.3g drift %0.3g/s jitter %0.1f ps duty %0.2f",
                     freq_hz / 1.0e6, offset, drift, jitter_ps, duty);
  endfunction

endclass
