// Stimulus random generator

// Every source of stimulus draws from an object of its own. The object's generator is seeded with
// srandom() and advanced only by its own randomize(), so objects created by the scoreboards and
// models, and draws of other sources, never move it. $urandom is not used, because it draws from
// the generator of the calling thread, which every new() in that thread advances.
class blm_rng;

  rand bit [31:0] value;

  function new(int unsigned seed, string source);
    this.srandom(int'(mix(seed, source)));
  endfunction

  // Hash the test's seed and the source's name into the source's own seed
  static function int unsigned mix(int unsigned seed, string source);
    int unsigned hash = 32'h811C_9DC5;
    for (int b = 0; b < 4; b++) hash = (hash ^ seed[8*b+:8]) * 32'h0100_0193;
    foreach (source[k]) hash = (hash ^ source[k]) * 32'h0100_0193;
    return hash;
  endfunction

  function int unsigned word();
    if (!this.randomize()) $fatal(1, "blm_rng: randomize failed");
    return value;
  endfunction

  // Draw from min to max, in either order, as $urandom_range does
  function int unsigned range(int unsigned max, int unsigned min = 0);
    longint unsigned low = min < max ? min : max;
    longint unsigned span = (min < max ? max : min) - low + 1;
    return int'(low + longint'(word()) % span);
  endfunction

endclass
