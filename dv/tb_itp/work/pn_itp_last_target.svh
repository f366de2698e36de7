// Tagless table of the last target seen at each index, for the comparison
// figures and as the BTB target of an answer without a hit.
class pn_itp_last_target;
  int unsigned        index_bits;
  bit          [37:0] last       [];
  bit                 valid      [];
  longint             branches;
  longint             misses;

  function new(int unsigned index_bits = 9);
    this.index_bits = index_bits;
    last = new[1 << index_bits];
    valid = new[1 << index_bits];
  endfunction

  function int unsigned index_of(bit [37:0] pc);
    return int'(pc) & ((1 << index_bits) - 1);
  endfunction

  function bit [37:0] predict(bit [37:0] pc);
    int unsigned i = index_of(pc);
    return valid[i] ? last[i] : pc + 38'd2;
  endfunction

  function void update(bit [37:0] pc, bit [37:0] target);
    int unsigned i = index_of(pc);
    branches++;
    if (!valid[i] || last[i] != target) misses++;
    valid[i] = 1;
    last[i]  = target;
  endfunction

  function real mpki();
    return branches ? 1000.0 * misses / branches : 0.0;
  endfunction
endclass
