class pn_gshare;
  int unsigned index_bits;
  bit [1:0]    counter[];
  int unsigned history;
  longint      branches;
  longint      misses;

  function new(int unsigned index_bits = 14);
    this.index_bits = index_bits;
    counter = new[1 << index_bits];
    foreach (counter[k]) counter[k] = 2'd1;  // weakly not taken
  endfunction

  function bit predict_update(bit [38:0] pc, bit outcome);
    int unsigned mask = (1 << index_bits) - 1;
    int unsigned index = (int'(pc[32:1]) ^ history) & mask;
    bit          taken = counter[index][1];

    branches++;
    if (taken != outcome) misses++;
    if (outcome && counter[index] != 2'd3) counter[index]++;
    if (!outcome && counter[index] != 2'd0) counter[index]--;
    history = ((history << 1) | outcome) & mask;
    return taken;
  endfunction

  function real mpki();
    return branches ? 1000.0 * misses / branches : 0.0;
  endfunction
endclass
