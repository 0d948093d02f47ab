// Random streams

// Each driver draws from its own xorshift stream. Verilator keeps one $urandom state for all
// processes, so draws from several processes in one time step would otherwise depend on the order
// in which a given build resumes them.
class fhd_random;
  bit [63:0] state;

  function new(int seed, int stream);
    state = 64'h9E37_79B9_7F4A_7C15 ^ {32'(stream), 32'(seed)};
    repeat (8) void'(word());
  endfunction

  function bit [31:0] word();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[63:32];
  endfunction

  // Same contract as $urandom_range: either bound may come first, both are included
  function int unsigned range(int unsigned first, int unsigned second = 0);
    bit [63:0] low = (first < second) ? 64'(first) : 64'(second);
    bit [63:0] high = (first < second) ? 64'(second) : 64'(first);
    return 32'(low + 64'(word()) % (high - low + 1));
  endfunction
endclass
