typedef class pn_mdp_be;

// MEMORY OPERATION
// One dispatch of a load or store. A refetch makes a new copy, so an op is
// dispatched at most once.
class pn_mdp_op;
  longint    seq;                       // dispatch order, which is program order
  bit        store;
  bit [37:0] pc;                        // PC bits 38:1
  bit [63:0] addr;
  int        size;
  int        src = -1;                  // trace record, -1 for random ops
  int        tag = -1;                  // store tag
  int        next_tag = -1;             // tag of the first store at or after this op, -1 if any
  int        slot;
  longint    accept_cycle = -1;

  // ANSWER
  bit        answered;
  longint    answer_cycle = -1;
  bit        wait_all;                  // waits for every older store
  bit        waits;
  int        wait_tag = -1;
  pn_mdp_op  wait_op;
  bit        needless;                  // waits, and overlaps no store it waits for
  bit        stale;                     // dispatched before the last reset

  // ISSUE
  longint    ready_at = -1;
  bit        issued;
  longint    issue_cycle = -1;
  bit        squashed;
  bit        violated;                  // waits for its squash

  static function pn_mdp_op make(bit store, bit [37:0] pc, bit [63:0] addr = 0, int size = 8, int src = -1);
    pn_mdp_op op = new();
    op.store = store;
    op.pc = pc;
    op.addr = addr;
    op.size = size;
    op.src = src;
    return op;
  endfunction

  function pn_mdp_op refetch();
    return make(store, pc, addr, size, src);
  endfunction

  function bit overlaps(pn_mdp_op other);
    return addr < other.addr + 64'(other.size) && other.addr < addr + 64'(size);
  endfunction

  function bit covers(pn_mdp_op other);
    return addr <= other.addr && other.addr + 64'(other.size) <= addr + 64'(size);
  endfunction

  function string image();
    return $sformatf("%s#%0d pc %h addr %h/%0d tag %0d accepted %0d", store ? "S" : "L", seq, pc, addr, size,
                     tag, accept_cycle);
  endfunction
endclass

// DISPATCH GROUP
// slot[i] is the slot of ops[i], in increasing order.
class pn_mdp_dispatch_group;
  pn_mdp_op ops[$];
  int       slot[$];
  longint   accept_cycle = -1;
  bit       killed;

  function int count_stores();
    int n = 0;
    foreach (ops[i]) n += ops[i].store;
    return n;
  endfunction
endclass

// OP SOURCE
class pn_mdp_source;
  virtual function pn_mdp_op next();
    return null;
  endfunction

  virtual function bit done();
    return 0;
  endfunction
endclass

// Loads and stores from small PC pools. Each PC has a home address, so
// loads and stores of one address meet again and store sets form.
class pn_mdp_random_source extends pn_mdp_source;
  int        p_store = 35;
  int        p_home = 85;
  int        n_addr = 12;
  bit [37:0] load_pc[$];
  bit [37:0] store_pc[$];
  bit [63:0] home[bit [37:0]];
  bit [63:0] base;

  function new(int loads = 12, int stores = 8);
    new_pools(loads, stores);
  endfunction

  function void new_pools(int loads, int stores);
    load_pc.delete();
    store_pc.delete();
    home.delete();
    base = {32'h0, $urandom} & ~64'hFFF;
    repeat (loads) load_pc.push_back(random_pc());
    repeat (stores) store_pc.push_back(random_pc());
    foreach (load_pc[i]) home[load_pc[i]] = random_addr();
    foreach (store_pc[i]) home[store_pc[i]] = random_addr();
  endfunction

  static function bit [37:0] random_pc();
    return {6'($urandom), $urandom};
  endfunction

  function bit [63:0] random_addr();
    return base + 64'(8 * $urandom_range(0, n_addr - 1));
  endfunction

  virtual function pn_mdp_op next();
    bit store = $urandom_range(0, 99) < p_store;
    bit [37:0] pc = store ? store_pc[$urandom_range(0, store_pc.size() - 1)]
                          : load_pc[$urandom_range(0, load_pc.size() - 1)];
    bit [63:0] addr = $urandom_range(0, 99) < p_home ? home[pc] : random_addr();
    int size = 1 << $urandom_range(0, 3);
    addr += 64'($urandom_range(0, 7)) & ~64'(size - 1);
    return pn_mdp_op::make(store, pc, addr, size);
  endfunction
endclass

// DISPATCH MODEL
// Groups of one to SLOTS ops on random slots, in program order, with gaps.
// A group comes from force_q first (null for a gap), then, unless held, from
// the random draw. Ops come from the refetch queue first, then from the source. A store
// whose queue entry is still held ends the group, and the store waits.
class pn_mdp_disp;
  pn_mdp_cfg    cfg;
  pn_mdp_source source;
  pn_mdp_random_source random_source;

  // KNOBS (PERCENT)
  int           p_valid = 90;
  int           p_empty = 2;            // offered groups with no valid slot
  int           p_junk = 30;            // random values in the fields that do not count
  int           p_any_tag = 50;         // first store after a flush or reset starts anywhere
  bit           stop;                   // no new ops from the source, refetches go on
  bit           hold;                   // forced groups only

  pn_mdp_dispatch_group  force_q[$];
  pn_mdp_op     replay_q[$];
  pn_mdp_dispatch_group  cur;
  int           next_tag = -1;          // -1 after a flush or reset: any tag
  longint       seq;
  longint       offered_at = -1;

  // COUNTS
  longint       n_offered;
  longint       n_accepted;
  longint       n_ops;
  longint       n_refetched;
  longint       n_sq_full;              // groups cut or held back for a held store-queue entry
  longint       n_refused;              // offered after reset and not taken

  // Hook to the back end, which owns the store queue
  pn_mdp_be     be;

  function new(pn_mdp_cfg cfg);
    this.cfg = cfg;
    random_source = new();
    source = random_source;
  endfunction

  function int tag_mask();
    return (1 << cfg.stag_w()) - 1;
  endfunction

  function bit idle();
    return cur == null && force_q.size() == 0 && replay_q.size() == 0 && (stop || source.done());
  endfunction

  function pn_mdp_op next_op();
    if (replay_q.size() > 0) return replay_q.pop_front();
    if (stop) return null;
    return source.next();
  endfunction

  // Random slot pattern of n slots
  function void pick_slots(int n, ref int slot[$]);
    int all[$];
    for (int k = 0; k < cfg.slots; k++) all.push_back(k);
    all.shuffle();
    slot.delete();
    for (int k = 0; k < n; k++) slot.push_back(all[k]);
    slot.sort();
  endfunction

  function pn_mdp_dispatch_group random_group();
    pn_mdp_dispatch_group g = new();
    int n = $urandom_range(0, 99) < p_empty ? 0 : $urandom_range(1, cfg.slots);
    int slot[$];
    pick_slots(n, slot);
    foreach (slot[i]) begin
      pn_mdp_op op = next_op();
      if (op == null) break;
      g.ops.push_back(op);
      g.slot.push_back(slot[i]);
    end
    if (n > 0 && g.ops.size() == 0) return null;
    return g;
  endfunction

  // Tags in program order. A random group keeps the ops before the first
  // store that cannot take its entry, and the rest go back to the refetch
  // queue. A forced group waits whole.
  function bit assign_tags(pn_mdp_dispatch_group g, bit whole);
    int t = next_tag;
    int keep = g.ops.size();
    int any = $urandom_range(0, tag_mask());
    for (int i = 0; i < g.ops.size(); i++) begin
      if (!g.ops[i].store) continue;
      if (t < 0) t = any;
      if (be.sq_busy(t)) begin
        keep = i;
        break;
      end
      t = (t + 1) & tag_mask();
    end
    if (keep < g.ops.size()) begin
      n_sq_full++;
      if (whole) return 0;
      for (int j = g.ops.size() - 1; j >= keep; j--) replay_q.push_front(g.ops[j]);
      while (g.ops.size() > keep) begin
        void'(g.ops.pop_back());
        void'(g.slot.pop_back());
      end
      if (keep == 0) return 0;
    end
    t = next_tag;
    foreach (g.ops[i]) begin
      if (g.ops[i].store && t < 0) t = any;
      g.ops[i].next_tag = t;
      if (g.ops[i].store) begin
        g.ops[i].tag = t;
        t = (t + 1) & tag_mask();
      end
    end
    next_tag = t;
    return 1;
  endfunction

  function void plan(longint c, ref pn_mdp_drive_t d);
    if (cur == null) begin
      pn_mdp_dispatch_group g = null;
      bit forced = force_q.size() > 0;
      bit empty;
      if (forced) g = force_q[0];
      else if (!hold && (replay_q.size() > 0 || !stop) && $urandom_range(0, 99) < p_valid) g = random_group();
      empty = g != null && g.ops.size() == 0;
      if (g != null && !empty && !assign_tags(g, forced)) g = null;
      if (forced && (g != null || force_q[0] == null)) void'(force_q.pop_front());
      cur = g;
      if (cur != null) begin
        foreach (cur.ops[i]) begin
          cur.ops[i].seq = seq++;
          cur.ops[i].slot = cur.slot[i];
        end
        offered_at = c;
      end
    end
    d.req_valid = cur != null;
    if ($urandom_range(0, 99) < p_junk) begin
      d.slot_valid = 4'h0;
      d.slot_store = 4'($urandom);
      for (int k = 0; k < 4; k++) begin
        d.slot_pc[k] = {6'($urandom), $urandom};
        d.slot_tag[k] = 7'($urandom);
      end
    end
    if (cur == null) begin
      d.slot_valid = 4'h0;
      return;
    end
    d.slot_valid = 4'h0;
    foreach (cur.ops[i]) begin
      int k = cur.slot[i];
      d.slot_valid[k] = 1;
      d.slot_store[k] = cur.ops[i].store;
      d.slot_pc[k] = cur.ops[i].pc;
      if (cur.ops[i].store) d.slot_tag[k] = 7'(cur.ops[i].tag);
    end
    n_offered++;
  endfunction

  function void observe(pn_mdp_sample_t s);
    if (cur == null || !s.in.req_valid) return;
    if (!s.in_reset && s.req_ready) begin
      cur.accept_cycle = s.cycle;
      foreach (cur.ops[i]) cur.ops[i].accept_cycle = s.cycle;
      n_accepted++;
      n_ops += cur.ops.size();
      be.accept(cur, s.cycle);
      cur = null;
    end else if (!s.in_reset) n_refused++;
  endfunction

  // A squash or flush of this cycle: the squashed ops are fetched again, and
  // a group not yet taken goes back behind them.
  function void restart(pn_mdp_op squashed[$], int tag);
    pn_mdp_op again[$];
    foreach (squashed[i]) again.push_back(squashed[i].refetch());
    if (cur != null) foreach (cur.ops[i]) again.push_back(cur.ops[i].refetch());
    cur = null;
    for (int i = again.size() - 1; i >= 0; i--) replay_q.push_front(again[i]);
    n_refetched += squashed.size();
    next_tag = tag;
  endfunction

  // Reset of the block alone: the group offered stays offered.
  function void reset_seen();
    if ($urandom_range(0, 99) < p_any_tag) next_tag = -1;
  endfunction
endclass
