// =============================================================================
// rw_tb_ref.svh
// Transaction-level reference model and checks
// =============================================================================

class rw_tb_ref;

  longint now;
  int errors;

  // One line can be watched, printing every message and state change
  bit watch_vld;
  rw_addr_t watch;
  int max_print = 30;

  // ---------------------------------------------------------------------------
  // Per-line serialization order
  // ---------------------------------------------------------------------------

  // Every store takes the next version of its line, so the version is the
  // position of the write in the line's serialization order.
  int unsigned latest[rw_addr_t];

  // Cache state of every agent of both sockets, by line and global index
  rw_cst_e holder[rw_addr_t][int];

  // Lines whose value changes can be checked, and reads that were checked
  longint reads_checked;
  longint stores_done;

  // Lines whose data an error path lost or whose copies an error left
  // behind. Their reads are checked for a whole pattern only.
  bit unchecked[rw_addr_t];

  // Reset of one bridge alone. The homes keep lost data as poison in memory
  // (interface specification, section 8), so a line whose newest value was
  // dropped stays checked: a read gives that value or poison. A reason to
  // stop checking is then only printed. Socket pairs whose link is down
  // after such a reset are kept by home and holder socket.
  bit order_kept;
  bit link_lost[int];

  // Lines whose memory stays current across the reset of a bridge alone,
  // with the reason: a shared record of the bridge dropped without a
  // snoop, or a poisoned snoop answer where the home did not record the
  // bridge holding the line E, M or O. A read of such a line must give its
  // newest value and never poison.
  string clean_kept[rw_addr_t];

  // Set while the fabric hands a message to an agent, so that a store made
  // as a grant completes is told from one that hits a copy the agent held
  bit granting;

  // Request completion times at the agents, from request to completion
  longint req_done;
  longint req_worst;
  rw_addr_t req_worst_addr;

  // ---------------------------------------------------------------------------
  // Operation accounting
  // ---------------------------------------------------------------------------

  tb_op_t open_ops[int];
  longint closed_at[int];
  int next_uid;
  longint ops_issued;
  longint ops_done;
  longint last_done_at;

  function new();
    errors         = 0;
    watch_vld      = 1'b0;
    watch          = '0;
    next_uid       = 0;
    ops_issued     = 0;
    ops_done       = 0;
    last_done_at   = 0;
    reads_checked  = 0;
    stores_done    = 0;
    req_done       = 0;
    req_worst      = 0;
    req_worst_addr = '0;
    order_kept     = 1'b0;
    granting       = 1'b0;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= max_print) begin
      $display("[%0d] ERROR %s", now, msg);
    end
  endfunction

  function void note(string msg);
    $display("[%0d] %s", now, msg);
  endfunction

  function int unsigned version(rw_addr_t addr);
    return latest.exists(addr) ? latest[addr] : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Coherence checks
  // ---------------------------------------------------------------------------

  // A copy handed to an agent must hold the last write of its line: no other
  // agent can write between the grant at the home and the arrival of the data.
  function void check_read(int gidx, rw_addr_t addr, int unsigned ver, bit ver_ok, string what);
    reads_checked++;
    if (!ver_ok) begin
      error($sformatf("%s: agent %0d line %h: data pattern corrupt", what, gidx, addr));
    end else if (ver != version(addr) && !unchecked.exists(addr)) begin
      error($sformatf(
            "%s: agent %0d line %h: read version %0d, serialization order has %0d",
            what,
            gidx,
            addr,
            ver,
            version(
                addr
            )
            ));
    end
  endfunction

  function void set_state(int gidx, rw_addr_t addr, rw_cst_e cst);
    if (watch_vld && addr == watch) begin
      note($sformatf("agent %0d line %h now %s", gidx, addr, cst_name(cst)));
    end
    holder[addr][gidx] = cst;
    check_swmr(addr);
  endfunction

  function rw_cst_e state_of(int gidx, rw_addr_t addr);
    if (holder.exists(addr) && holder[addr].exists(gidx)) begin
      return holder[addr][gidx];
    end
    return CST_I;
  endfunction

  // A copy held across a link that is down after a reset alone is outside
  // coherence until it is dropped as the link comes up (interface
  // specification, section 8, duty 3). No agent may use it in between, so
  // it counts neither as a reader nor as a writer.
  function bit held_across(rw_addr_t addr, int gidx);
    return link_lost.exists(home_of(addr) * SOCKETS + gidx / N_AGENT);
  endfunction

  function void cut_link(int first, int second, bit down);
    if (down) begin
      link_lost[first*SOCKETS+second] = 1'b1;
      link_lost[second*SOCKETS+first] = 1'b1;
    end else begin
      link_lost.delete(first * SOCKETS + second);
      link_lost.delete(second * SOCKETS + first);
    end
  endfunction

  // Single writer: an E or M copy excludes every other copy, and at most one
  // copy is owned (O or M), across both sockets
  function void check_swmr(rw_addr_t addr);
    int    unique_copies;
    int    owned_copies;
    int    valid_copies;
    string list;
    unique_copies = 0;
    owned_copies  = 0;
    valid_copies  = 0;
    list          = "";
    foreach (holder[addr][gidx]) begin
      rw_cst_e cst;
      cst = holder[addr][gidx];
      if (held_across(addr, gidx)) begin
        continue;
      end
      if (cst_valid(cst)) begin
        valid_copies++;
        list = {list, $sformatf(" %0d:%s", gidx, cst_name(cst))};
      end
      if ((cst == CST_E) || (cst == CST_M)) begin
        unique_copies++;
      end
      if (cst_dirty(cst)) begin
        owned_copies++;
      end
    end
    if (((unique_copies > 0 && valid_copies > 1) || owned_copies > 1) && !unchecked.exists(
            addr
        )) begin
      error($sformatf("single writer broken on line %h, holders%s", addr, list));
    end
  endfunction

  // A store is a new write at the end of the line's order. A grant that
  // the bridge sent before the loss may still complete a store, but a
  // store that hits a copy held across a lost link is a fault of the
  // agent model.
  function int unsigned store(int gidx, rw_addr_t addr);
    if (held_across(addr, gidx) && !granting) begin
      error($sformatf(
            "model error: agent %0d stores to its copy of line %h across a link that is down",
            gidx,
            addr
            ));
    end
    stores_done++;
    latest[addr]       = version(addr) + 1;
    holder[addr][gidx] = CST_M;
    check_swmr(addr);
    return latest[addr];
  endfunction

  function void mark_unchecked(rw_addr_t addr, string why);
    if (order_kept) begin
      note($sformatf("line %h still checked for order: %s", addr, why));
      return;
    end
    if (!unchecked.exists(addr)) begin
      note($sformatf("line %h no longer checked for order: %s", addr, why));
    end
    unchecked[addr] = 1'b1;
  endfunction

  function void keep_clean(rw_addr_t addr, string why);
    if (watch_vld && addr == watch) begin
      note($sformatf("line %h expected clean, as %s", addr, why));
    end
    if (!clean_kept.exists(addr)) begin
      clean_kept[addr] = why;
    end
  endfunction

  // Poisoned data given to agent gidx. Across a link that is down the
  // bridge completes reads with poison, so only reads on the home's side
  // or over a working link are checked.
  function void poisoned_read(int gidx, rw_addr_t addr, string what);
    if (clean_kept.exists(addr) && !held_across(addr, gidx)) begin
      error($sformatf(
            "%s: agent %0d line %h: poisoned, expected version %0d, as %s",
            what,
            gidx,
            addr,
            version(
                addr
            ),
            clean_kept[addr]
            ));
    end
  endfunction

  // A socket cut off by the reset of its bridge leaves the system: its
  // copies and its open operations are dropped
  function void drop_socket(int s);
    int gone[$];
    foreach (holder[addr]) begin
      for (int agent = 0; agent < N_AGENT; agent++) begin
        holder[addr].delete(s * N_AGENT + agent);
      end
    end
    foreach (open_ops[uid]) begin
      if (open_ops[uid].sock == s) begin
        gone.push_back(uid);
      end
    end
    foreach (gone[index]) begin
      open_ops.delete(gone[index]);
    end
  endfunction

  function void request_done(rw_addr_t addr, longint cycles);
    req_done++;
    if (cycles > req_worst) begin
      req_worst      = cycles;
      req_worst_addr = addr;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------

  function int op_open(int sock, int agent, tb_aop_e op, rw_addr_t addr);
    tb_op_t entry;
    entry.uid           = next_uid++;
    entry.sock          = sock;
    entry.agent         = agent;
    entry.op            = op;
    entry.addr          = addr;
    entry.t_issue       = now;
    open_ops[entry.uid] = entry;
    ops_issued++;
    return entry.uid;
  endfunction

  function void op_close(int uid);
    if (!open_ops.exists(uid)) begin
      error($sformatf("operation %0d completed twice", uid));
      return;
    end
    open_ops.delete(uid);
    closed_at[uid] = now;
    ops_done++;
    last_done_at = now;
  endfunction

  function int ops_open();
    return open_ops.num();
  endfunction

  function void dump_open(int limit);
    int shown;
    shown = 0;
    foreach (open_ops[uid]) begin
      if (shown < limit) begin
        $display("  open op %0d: s%0d a%0d %s line %h since %0d", uid, open_ops[uid].sock,
                 open_ops[uid].agent, aop_name(open_ops[uid].op), open_ops[uid].addr,
                 open_ops[uid].t_issue);
      end
      shown++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Measurements
  // ---------------------------------------------------------------------------

  // Every measurement prints one line: MEASURE <name> <value> <unit> target
  // <target> <verdict>. A measurement with a target fails the test when it
  // misses, and one without a target is printed as INFO.
  function void measure(string name, real value, string unit, string cmp, real target,
                        bit has_target);
    bit ok;
    if (!has_target) begin
      $display("MEASURE %s %0.2f %s target none INFO", name, value, unit);
      return;
    end
    ok = (cmp == "<=") ? (value <= target) : (value >= target);
    $display("MEASURE %s %0.2f %s target %0.2f %s", name, value, unit, target,
             ok ? "PASS" : "FAIL");
    if (!ok) begin
      error($sformatf("%s %0.2f %s misses its target %s %0.2f", name, value, unit, cmp, target));
    end
  endfunction

  // A figure listed against a target it is not checked against
  function void measure_info(string name, real value, string unit, string target);
    $display("MEASURE %s %0.2f %s target %s INFO", name, value, unit, target);
  endfunction

endclass
