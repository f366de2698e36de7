class pn_mdp_mtrace;
  string        path;
  bit           store[];
  bit    [38:0] pc[];                   // byte addresses
  bit    [63:0] addr[];
  int           size[];
  int           loads;
  bit           complete;               // every record was read
  string        notes[$];

  function new(string path);
    this.path = path;
  endfunction

  function int count();
    return pc.size();
  endfunction

  // Records "L <pc> <addr> <size>" or "S <pc> <addr> <size>", hex PC and
  // address. With a limit, reading stops after that many loads.
  function bit load(int load_limit = 0);
    int        fd;
    int        line_no = 0;
    string     line;
    string     kind;
    bit [63:0] pc_value;
    bit [63:0] addr_value;
    int        size_value;
    bit        stores[$];
    bit [38:0] pcs[$];
    bit [63:0] addrs[$];
    int        sizes[$];

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("trace %s: cannot open", path);
      return 0;
    end
    while ((load_limit == 0 || loads < load_limit) && $fgets(line, fd) > 0) begin
      line_no++;
      if (line.len() == 0 || line[0] == "\n") continue;
      if (line[0] == "#") begin
        notes.push_back(line.substr(1, line.len() - 2));
        continue;
      end
      if ($sscanf(line, "%s %h %h %d", kind, pc_value, addr_value, size_value) != 4 || !(kind == "L" || kind == "S") ||
          pc_value >> 39 != 0 || !(size_value inside {1, 2, 4, 8, 16})) begin
        $error("trace %s line %0d: bad record '%s'", path, line_no, line);
        $fclose(fd);
        return 0;
      end
      stores.push_back(kind == "S");
      pcs.push_back(pc_value[38:0]);
      addrs.push_back(addr_value);
      sizes.push_back(size_value);
      loads += kind == "L";
    end
    complete = $fgets(line, fd) <= 0;
    $fclose(fd);
    if (pcs.size() == 0) begin
      $error("trace %s: no records", path);
      return 0;
    end
    store = new[pcs.size()];
    pc = new[pcs.size()];
    addr = new[pcs.size()];
    size = new[pcs.size()];
    foreach (pcs[k]) begin
      store[k] = stores[k];
      pc[k] = pcs[k];
      addr[k] = addrs[k];
      size[k] = sizes[k];
    end
    return 1;
  endfunction

  function int distinct_pcs();
    bit seen[bit [38:0]];
    foreach (pc[k]) seen[pc[k]] = 1;
    return seen.num();
  endfunction

  function int stores();
    return count() - loads;
  endfunction
endclass

// TRACE SOURCE
// Records in order, from the start again at the end when wrap is set.
class pn_mdp_trace_source extends pn_mdp_source;
  pn_mdp_mtrace trace;
  int           pos;
  bit           wrap;
  longint       passes;

  function new(pn_mdp_mtrace trace, bit wrap = 0);
    this.trace = trace;
    this.wrap = wrap;
  endfunction

  virtual function pn_mdp_op next();
    pn_mdp_op op;
    if (pos >= trace.count()) begin
      if (!wrap) return null;
      pos = 0;
      passes++;
    end
    op = pn_mdp_op::make(trace.store[pos], trace.pc[pos][38:1], trace.addr[pos], trace.size[pos], pos);
    pos++;
    return op;
  endfunction

  virtual function bit done();
    return !wrap && pos >= trace.count();
  endfunction
endclass
