package itab_pkg;

  typedef struct {
    bit        valid;
    bit [9:0]  tag;
    bit [1:0]  ctr;
    bit [37:0] target;
  } itab_entry_t;

  // Levels are coded as on the record: 0 none, 1 T0, k + 1 for Tk.
  typedef struct {
    bit        hit;
    bit [37:0] target;
    bit        strong_answer;
    bit [7:0]  chunk;
    int        prov;
    int        alt;
    int        used;
    bit [37:0] prov_target;
    bit [1:0]  prov_ctr;
    bit [37:0] alt_target;
  } itab_answer_t;

  class itab_model;
    int          nt;
    itab_entry_t t0 [];
    itab_entry_t tab[] [];  // [k - 1][index]
    bit          u  [] [];  // [k - 1][index]

    function new(int t0_n, int nt, int tab_n);
      this.nt = nt;
      t0 = new[t0_n];
      tab = new[nt];
      u = new[nt];
      foreach (tab[k]) begin
        tab[k] = new[tab_n];
        u[k]   = new[tab_n];
      end
      clear();
    endfunction

    function void clear();
      foreach (t0[i]) t0[i] = '{default: 0};
      foreach (tab[k, i]) begin
        tab[k][i] = '{default: 0};
        u[k][i]   = 1'b0;
      end
    endfunction

    static function bit [7:0] chunk(bit [37:0] target);
      return target[7:0] ^ target[15:8] ^ target[23:16] ^ target[31:24] ^ {2'b00, target[37:32]};
    endfunction

    // Entries as read: read[0] from T0, read[k] from Tk.
    function itab_answer_t lookup(itab_entry_t read[], bit [9:0] tags[], bit enable);
      itab_answer_t answer = '{default: 0};
      itab_entry_t  used;

      for (int k = nt; k >= 1; k--) begin
        if (read[k].valid && read[k].tag == tags[k-1]) begin
          if (answer.prov == 0) answer.prov = k + 1;
          else if (answer.alt == 0) answer.alt = k + 1;
        end
      end
      if (answer.prov == 0) begin
        if (read[0].valid) answer.prov = 1;
      end else if (answer.alt == 0 && read[0].valid) begin
        answer.alt = 1;
      end

      answer.used = answer.prov;
      if (answer.prov > 1 && read[answer.prov-1].ctr == 0 && answer.alt != 0)
        answer.used = answer.alt;

      if (answer.prov != 0) begin
        answer.prov_target = read[answer.prov-1].target;
        answer.prov_ctr = read[answer.prov-1].ctr;
      end
      if (answer.alt != 0) answer.alt_target = read[answer.alt-1].target;

      if (enable && answer.prov != 0) begin
        used = read[answer.used-1];
        answer.hit = 1'b1;
        answer.target = used.target;
        answer.strong_answer = (used.ctr == 2'd3);
        answer.chunk = chunk(used.target);
      end
      return answer;
    endfunction

  endclass

endpackage
