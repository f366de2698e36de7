class pn_itp_itrace;
  string        path;
  bit    [38:0] pc                                 [];  // byte addresses
  bit    [38:0] target                             [];
  bit           complete;  // every record was read
  string        notes                              [$                    ];

  function new(string path);
    this.path = path;
  endfunction

  function int size();
    return pc.size();
  endfunction

  // Records of "<pc hex> <target hex>", byte addresses
  function bit load(int limit = 0);
    int           fd;
    int           line_no = 0;
    string        line;
    bit    [63:0] pc_value;
    bit    [63:0] target_value;
    bit    [38:0] pcs          [$];
    bit    [38:0] targets      [$];

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("trace %s: cannot open", path);
      return 0;
    end

    while ((limit == 0 || pcs.size() < limit) && $fgets(
        line, fd
    ) > 0) begin
      line_no++;
      if (line.len() == 0 || line[0] == "\n") continue;
      if (line[0] == "#") begin
        notes.push_back(line.substr(1, line.len() - 2));
        continue;
      end
      if ($sscanf(
              line, "%h %h", pc_value, target_value
          ) != 2 || pc_value >> 39 != 0 || target_value >> 39 != 0 || target_value[0]) begin
        $error("trace %s line %0d: bad record '%s'", path, line_no, line);
        $fclose(fd);
        return 0;
      end
      pcs.push_back(pc_value[38:0]);
      targets.push_back(target_value[38:0]);
    end
    complete = $fgets(line, fd) <= 0;
    $fclose(fd);

    if (pcs.size() == 0) begin
      $error("trace %s: no records", path);
      return 0;
    end
    pc = new[pcs.size()];
    target = new[pcs.size()];
    foreach (pcs[k]) begin
      pc[k] = pcs[k];
      target[k] = targets[k];
    end
    return 1;
  endfunction

  function int distinct_sites();
    bit seen[bit [38:0]];
    foreach (pc[k]) seen[pc[k]] = 1;
    return seen.num();
  endfunction
endclass
