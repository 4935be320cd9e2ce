// Schedule of the clk_aon edges: a nominal 10 ns period (100 MHz) whose half-period varies by
// up to +/- JitterPs on every edge, from a fixed seed, and a random phase against clk_core.
// The edges are computed ahead, so the environment can name the aon edge that will perform an
// access before it presents it. A rising aon edge is kept at least GuardPs away from every
// clk_core rising edge, so which core edge comes first is never a simulator race (a zero-delay
// simulation has no metastable window to model).
class wdt_aon_clock;

  localparam longint unsigned HalfPs = 5000;
  localparam longint unsigned JitterPs = 150;  // 3 % of the half-period
  localparam longint unsigned GuardPs = 200;

  longint unsigned core_phase_ps;  // first clk_core rising edge
  longint unsigned core_period_ps;
  longint unsigned rise_ps[$];  // rise_ps[i]: time of aon rising edge i + 1
  longint unsigned fall_ps[$];  // fall_ps[i]: the falling edge after rise i + 1
  longint unsigned next_rise_ps;
  bit [31:0] lfsr;  // own generator, so the schedule depends on the seed alone

  function new(int unsigned seed, longint unsigned core_phase_ps, longint unsigned core_period_ps,
               longint unsigned aon_phase_ps);
    this.core_phase_ps  = core_phase_ps;
    this.core_period_ps = core_period_ps;
    next_rise_ps        = aon_phase_ps;
    lfsr                = seed | 32'h1;
  endfunction

  // xorshift32
  function longint unsigned half();
    lfsr ^= lfsr << 13;
    lfsr ^= lfsr >> 17;
    lfsr ^= lfsr << 5;
    return HalfPs - JitterPs + longint'(lfsr) % (2 * JitterPs + 1);
  endfunction

  // Distance of t to the nearest clk_core rising edge.
  function longint unsigned core_dist(longint unsigned t);
    longint unsigned r;
    if (t < core_phase_ps) return core_phase_ps - t;
    r = (t - core_phase_ps) % core_period_ps;
    return (r < core_period_ps - r) ? r : core_period_ps - r;
  endfunction

  // Extends the schedule until it holds rising edge n (1-based).
  function void extend(int unsigned n);
    while (rise_ps.size() < n) begin
      longint unsigned t = next_rise_ps;
      longint unsigned f;
      while (core_dist(t) < GuardPs) t += GuardPs;
      rise_ps.push_back(t);
      f = t + half();
      fall_ps.push_back(f);
      next_rise_ps = f + half();
    end
  endfunction

  // Time of rising edge n (1-based).
  function longint unsigned rise(int unsigned n);
    extend(n);
    return rise_ps[n-1];
  endfunction

  function longint unsigned fall(int unsigned n);
    extend(n);
    return fall_ps[n-1];
  endfunction

endclass
