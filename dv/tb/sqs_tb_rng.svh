// xorshift64* so that a seed gives the same stream in every simulator
class sqs_rng;
  local bit [63:0] state;

  function new(longint unsigned seed, int unsigned stream);
    state = seed ^ (64'h9e37_79b9_7f4a_7c15 * 64'(stream + 1));
    if (state == 0) begin
      state = 64'h1;
    end
    repeat (4) void'(next());
  endfunction

  function int unsigned next();
    bit [63:0] product;
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    product = state * 64'h2545_f491_4f6c_dd1d;
    return product[63:32];
  endfunction

  function int unsigned below(int unsigned limit);
    return (limit == 0) ? 0 : next() % limit;
  endfunction

  function int range(int low, int high);
    if (high <= low) begin
      return low;
    end
    return low + int'(below(high - low + 1));
  endfunction

  function bit percent(int unsigned chance);
    return below(100) < chance;
  endfunction

  function bit permille(int unsigned chance);
    return below(1000) < chance;
  endfunction
endclass
