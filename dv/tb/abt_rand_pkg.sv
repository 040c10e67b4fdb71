// Random streams of the benches, drawn alike in every simulator.
package abt_rand_pkg;

  localparam real PI = 3.141592653589793;

  // The runners pass the seed of the test list as +test_seed. The simulators' own seeds
  // feed generators that differ from one simulator to the next, so no bench draws from them.
  function automatic longint unsigned test_seed();
    longint unsigned value;
    if (!$value$plusargs("test_seed=%d", value)) value = 1;
    return value;
  endfunction

  // FNV-1a, so that every named stream starts apart
  function automatic longint unsigned name_hash(string name);
    longint unsigned hash;
    hash = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      hash ^= longint'(name[i]);
      hash *= 64'h0000_0100_0000_01B3;
    end
    return hash;
  endfunction

  // SplitMix64 generator, one object per stream. A stream that only one process draws from
  // gives the same values whatever order the simulator runs its processes in.
  class abt_rand;
    local longint unsigned state;

    function new(string stream);
      state = test_seed() ^ name_hash(stream);
    endfunction

    function longint unsigned next64();
      longint unsigned mixed;
      state += 64'h9E37_79B9_7F4A_7C15;
      mixed = state;
      mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
      return mixed ^ (mixed >> 31);
    endfunction

    function int unsigned next32();
      longint unsigned value;
      value = next64();
      return value[63:32];
    endfunction

    // Bounds in either order, as for $urandom_range
    function int unsigned range(int unsigned high, int unsigned low = 0);
      longint unsigned span;
      longint unsigned scaled;
      int unsigned     first;
      first = (high < low) ? high : low;
      span  = longint'(high) + longint'(low) - 2 * longint'(first) + 1;
      scaled = longint'(next32()) * span;
      return first + int'(scaled >> 32);
    endfunction

    // Open interval (0, 1)
    function real uniform();
      return (real'(next32()) + 1.0) / 4294967297.0;
    endfunction

    // Box-Muller. The two draws are taken in turn, because the order in which a simulator
    // evaluates the operands of one expression is not defined.
    function real gaussian();
      real radius;
      real angle;
      radius = $sqrt(-2.0 * $ln(uniform()));
      angle  = 2.0 * PI * uniform();
      return radius * $cos(angle);
    endfunction
  endclass

endpackage
