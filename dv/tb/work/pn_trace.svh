class pn_trace;
  string     path;
  bit [38:0] pc[];
  bit        outcome[];
  int        taken;
  bit        complete;                  // every record was read
  string     notes[$];

  function new(string path);
    this.path = path;
  endfunction

  function int size();
    return pc.size();
  endfunction

  // Records of "<pc hex> <0|1>"
  function bit load(int limit = 0);
    int           fd;
    int           line_no = 0;
    string        line;
    bit [63:0]    value;
    int           bit_value;
    bit [38:0]    pcs[$];
    bit           outcomes[$];

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("trace %s: cannot open", path);
      return 0;
    end

    while ((limit == 0 || pcs.size() < limit) && $fgets(line, fd) > 0) begin
      line_no++;
      if (line.len() == 0 || line[0] == "\n") continue;
      if (line[0] == "#") begin
        notes.push_back(line.substr(1, line.len() - 2));
        continue;
      end
      if ($sscanf(line, "%h %d", value, bit_value) != 2 || bit_value > 1 || bit_value < 0 ||
          value >> 39 != 0) begin
        $error("trace %s line %0d: bad record '%s'", path, line_no, line);
        $fclose(fd);
        return 0;
      end
      pcs.push_back(value[38:0]);
      outcomes.push_back(bit_value[0]);
      taken += bit_value;
    end
    complete = $fgets(line, fd) <= 0;
    $fclose(fd);

    if (pcs.size() == 0) begin
      $error("trace %s: no records", path);
      return 0;
    end
    pc = new[pcs.size()];
    outcome = new[pcs.size()];
    foreach (pcs[k]) begin
      pc[k] = pcs[k];
      outcome[k] = outcomes[k];
    end
    return 1;
  endfunction

  // Branches k and k+1 share a block when they sit in one 32-byte block in
  // ascending order and k falls through.
  function int block_size(int k);
    if (k + 1 >= pc.size()) return 1;
    if (outcome[k] || pc[k][38:5] != pc[k+1][38:5] || pc[k+1][4:1] <= pc[k][4:1]) return 1;
    return 2;
  endfunction

  // Keeps the first n blocks
  function void cut_blocks(int n);
    int k = 0;
    int kept = 0;
    while (k < pc.size() && kept < n) begin
      k += block_size(k);
      kept++;
    end
    if (k == pc.size()) return;
    complete = 0;
    pc = new[k](pc);
    outcome = new[k](outcome);
    taken = 0;
    foreach (outcome[i]) taken += outcome[i];
  endfunction

  // Block counts of the generator header, -1 when absent
  function void header_blocks(output int blocks, output int two);
    blocks = -1;
    two = -1;
    foreach (notes[k]) if ($sscanf(notes[k], " blocks %d two-branch %d", blocks, two) == 2) return;
    blocks = -1;
    two = -1;
  endfunction
endclass
