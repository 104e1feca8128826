// =============================================================================
// rw_tb_case.svh
// Directed case file reader
// =============================================================================

class rw_tb_case;

  typedef struct {
    int       sock;
    int       agent;
    rw_addr_t addr;
    string    name;
    rw_cst_e  cst;
  } init_t;

  typedef struct {
    longint   at;
    int       sock;
    int       agent;
    tb_aop_e  op;
    rw_addr_t addr;
  } step_t;

  typedef struct {
    rw_addr_t addr;
    int       cycles;
  } delay_t;

  // The state an agent must hold a line in at a given time
  typedef struct {
    longint   at;
    int       sock;
    int       agent;
    rw_addr_t addr;
    rw_cst_e  cst;
  } state_t;

  // An operation of the timeline that must complete by a given time
  typedef struct {
    int       sock;
    int       agent;
    rw_addr_t addr;
    longint   by;
  } deadline_t;

  // A hold names a fabric channel (fab) or link VC (lnk) of one socket
  typedef struct {
    bit           lnk;
    int           index;
    int           sock;
    longint from;
    longint       to;
  } hold_t;

  // A quiesce step written to one bridge on the timeline
  typedef struct {
    longint at;
    int     bridge;
    int     step;
  } quiesce_t;

  // A header that the faulty peer sends to one bridge. A response or data
  // header names a free tracker of the given kind, or with active set the
  // active tracker of that kind that holds the line, or with raw set the
  // link tracker number trk as written. A new request or snoop (fresh set)
  // carries any opcode on its VC.
  typedef struct {
    longint   at;
    int       bridge;
    rw_kind_e kind;
    rw_op_e   op;
    rw_addr_t addr;
    bit       active;
    bit       fresh;
    bit       raw;
    int       trk;
    rw_vc_e   vc;
  } fault_t;

  // A (state, event) pair that the trace of one socket must show, or must
  // never show
  typedef struct {
    int       sock;
    rw_tidx_t tidx;
    string    text;
    bit       absent;
  } row_t;

  rw_tb_ref ref_m;
  string path;
  init_t inits[$];
  step_t steps[$];
  hold_t holds[$];
  hold_t stalls[$];
  quiesce_t quiesces[$];
  fault_t faults[$];
  delay_t delays[$];
  deadline_t deadlines[$];
  state_t states[$];
  bit expect_full[SOCKETS][4];
  bit poison_expected[SOCKETS];
  int poison_count[SOCKETS];
  bit expect_victim_snoop[SOCKETS];
  row_t rows[$];
  bit expect_timeout[BRIDGES];
  bit expect_way_retry[BRIDGES];
  bit expect_snoop_full[BRIDGES][4];
  longint link_down_at;
  bit keep_order;
  bit expect_snoop_held[BRIDGES];
  longint expect_owed;
  rw_addr_t unchecked[$];
  rw_addr_t home_poison[$];
  rw_addr_t home_err[$];
  bit poison[SOCKETS];
  int link_delay;
  longint expect_done;

  function new(rw_tb_ref model);
    ref_m        = model;
    link_delay   = -1;
    expect_done  = -1;
    link_down_at = -1;
    keep_order   = 1'b0;
    expect_owed  = 0;
    for (int sock = 0; sock < SOCKETS; sock++) begin
      poison[sock]              = 1'b0;
      poison_expected[sock]     = 1'b0;
      poison_count[sock]        = -1;
      expect_victim_snoop[sock] = 1'b0;
    end
    for (int bridge = 0; bridge < BRIDGES; bridge++) begin
      expect_timeout[bridge]    = 1'b0;
      expect_way_retry[bridge]  = 1'b0;
      expect_snoop_held[bridge] = 1'b0;
      for (int kind = 0; kind < 4; kind++) begin
        expect_snoop_full[bridge][kind] = 1'b0;
      end
    end
  endfunction

  static function void split(string text, ref string words[$]);
    string word;
    word = "";
    words.delete();
    for (int index = 0; index < text.len(); index++) begin
      byte c;
      c = text[index];
      if (c == "#") begin
        break;
      end
      if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
        if (word.len() > 0) begin
          words.push_back(word);
        end
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() > 0) begin
      words.push_back(word);
    end
  endfunction

  // A prefixed number such as s1, a3 or x7
  static function bit field(string word, byte prefix, int limit, output int value);
    string digits;
    value = -1;
    if (word.len() < 2 || word[0] != prefix) begin
      return 1'b0;
    end
    digits = word.substr(1, word.len() - 1);
    foreach (digits[index]) begin
      if (digits[index] < "0" || digits[index] > "9") begin
        return 1'b0;
      end
    end
    value = digits.atoi();
    return value < limit;
  endfunction

  static function bit number(string word, output longint value);
    value = 0;
    if (word.len() == 0) begin
      return 1'b0;
    end
    foreach (word[index]) begin
      if (word[index] < "0" || word[index] > "9") begin
        return 1'b0;
      end
    end
    value = longint'(word.atoi());
    return 1'b1;
  endfunction

  static function bit state(string word, output rw_cst_e cst);
    cst = CST_I;
    case (word)
      "I":     cst = CST_I;
      "S":     cst = CST_S;
      "E":     cst = CST_E;
      "O":     cst = CST_O;
      "M":     cst = CST_M;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  static function bit operation(string word, output tb_aop_e op);
    op = AOP_RDS;
    case (word)
      "rds":   op = AOP_RDS;
      "rdu":   op = AOP_RDU;
      "clu":   op = AOP_CLU;
      "wb":    op = AOP_WB;
      "evict": op = AOP_EVICT;
      "store": op = AOP_STORE;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  static function bit tracker_kind(string word, output rw_kind_e kind);
    kind = KIND_OTRK;
    case (word)
      "out":     kind = KIND_OTRK;
      "in":      kind = KIND_ITRK;
      "snp_out": kind = KIND_SNP_OUT;
      "snp_in":  kind = KIND_SNP_IN;
      default:   return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Free tracker (out), active tracker holding the line (out_active), link
  // tracker number as sent (t200), or a new request or snoop (req, snp)
  static function bit fault_kind(string word, ref fault_t entry);
    string base;
    entry.active = 1'b0;
    entry.fresh  = 1'b0;
    entry.raw    = 1'b0;
    entry.trk    = -1;
    entry.vc     = VC_RSP;
    if (field(word, "t", 2 ** LTRK_W, entry.trk)) begin
      entry.raw = 1'b1;
      return 1'b1;
    end
    case (word)
      "req": begin
        entry.fresh = 1'b1;
        entry.vc    = VC_REQ;
        return 1'b1;
      end
      "snp": begin
        entry.fresh = 1'b1;
        entry.vc    = VC_SNP;
        return 1'b1;
      end
      default: ;
    endcase
    base = word;
    if (word.len() > 7 && word.substr(word.len() - 7, word.len() - 1) == "_active") begin
      entry.active = 1'b1;
      base         = word.substr(0, word.len() - 8);
    end
    return tracker_kind(base, entry.kind);
  endfunction

  // Any opcode, for a new request or snoop of the faulty peer
  static function bit raw_op(string word, output rw_op_e op);
    longint value;
    op = OP_NOP;
    if (!number(word, value) || value > 31) begin
      return 1'b0;
    end
    op = rw_op_e'(5'(value));
    return 1'b1;
  endfunction

  // Opcodes of the link response and data VCs
  static function bit answer_op(string word, output rw_op_e op);
    op = OP_COMP;
    case (word)
      "comp":       op = OP_COMP;
      "wrgo":       op = OP_WR_GO;
      "snprsp":     op = OP_SNP_RSP;
      "owned":      op = OP_OWNED_LOCAL;
      "stale":      op = OP_STALE;
      "errrsp":     op = OP_ERR_RSP;
      "compdata":   op = OP_COMP_DATA;
      "snprspdata": op = OP_SNP_RSP_DATA;
      "wrdata":     op = OP_WR_DATA;
      default:      return 1'b0;
    endcase
    return 1'b1;
  endfunction

  static function bit channel(string word, output bit lnk, output int index);
    lnk   = 1'b0;
    index = 0;
    case (word)
      "fab_req": index = CH_REQ;
      "fab_snp": index = CH_SNP;
      "fab_rsp": index = CH_RSP;
      "fab_dat": index = CH_DAT;
      "lnk_req": begin
        lnk   = 1'b1;
        index = int'(VC_REQ);
      end
      "lnk_snp": begin
        lnk   = 1'b1;
        index = int'(VC_SNP);
      end
      "lnk_rsp": begin
        lnk   = 1'b1;
        index = int'(VC_RSP);
      end
      "lnk_dat": begin
        lnk   = 1'b1;
        index = int'(VC_DAT);
      end
      default:   return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Lines x0 to x127 and then y0 to y255 follow each other. Lines c0 to c31
  // share the filter set of x1. On two sockets they are homed in socket 1
  // like it, and on three sockets c2, c5 and every third one after them
  // share its home, socket 2. Lines d0 to d31 share the set of x0 in the
  // same way, homed in socket 0 on two sockets.
  static function bit line_addr(string word, output rw_addr_t addr);
    int index;
    addr = '0;
    if (field(word, "x", 128, index)) begin
      addr = xline(index);
      return 1'b1;
    end
    if (field(word, "y", 256, index)) begin
      addr = xline(128 + index);
      return 1'b1;
    end
    if (field(word, "c", 32, index)) begin
      addr = xline(1) + rw_addr_t'(SF_SETS) * (rw_addr_t'(index) + 40'd1);
      return 1'b1;
    end
    if (field(word, "d", 32, index)) begin
      addr = xline(0) + rw_addr_t'(SF_SETS) * (rw_addr_t'(index) + 40'd1);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Tracker states by the names of the protocol specification
  static function bit tracker_state(string word, output rw_state_t st);
    string names[2][16] = '{
        '{
            "H_IDLE",
            "H_RD",
            "H_RU",
            "H_RU_LD",
            "H_RU_LC",
            "H_RU_LO",
            "H_RU_S",
            "H_RU_D",
            "H_RU_DX",
            "H_OL",
            "H_ACK",
            "H_WB",
            "H_WBO",
            "H_WBL",
            "H_DONE",
            "SI_SNP"
        },
        '{
            "A_IDLE",
            "A_RD",
            "A_RDS",
            "A_RD_VX",
            "A_DV_X",
            "A_RD_V",
            "A_RD_VR",
            "A_GR_X",
            "A_DV",
            "A_DV_R",
            "A_DV_G",
            "A_DV2",
            "A_WB",
            "A_WBD",
            "SO_SNP",
            "SO_SNPP"
        }
    };
    st = '0;
    for (int side = 0; side < 2; side++) begin
      for (int index = 0; index < 16; index++) begin
        if (names[side][index] == word) begin
          st = rw_state_t'(index);
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // An event code by its name in rw_pkg, an agent-side base taking the
  // filter state as a suffix (EV_A_L_WB+I)
  static function bit event_code(string word, output rw_ecode_e code);
    string     base;
    int        add;
    rw_ecode_e each;
    base = word;
    add  = 0;
    code = EV_H_F_RDS;
    if (word.len() > 2 && word[word.len()-2] == "+") begin
      base = word.substr(0, word.len() - 3);
      case (word[word.len()-1])
        "I":     add = int'(FST_I);
        "S":     add = int'(FST_S);
        "O":     add = int'(FST_O);
        "E":     add = int'(FST_E);
        default: return 1'b0;
      endcase
    end
    each = each.first();
    forever begin
      if (each.name() == base) begin
        code = rw_ecode_e'(int'(each) + add);
        return 1'b1;
      end
      if (each == each.last()) begin
        return 1'b0;
      end
      each = each.next();
    end
  endfunction

  function bit push_row(int sock, string state_word, string event_word, bit absent);
    row_t      entry;
    rw_state_t st;
    rw_ecode_e code;
    if (!tracker_state(state_word, st) || !event_code(event_word, code)) begin
      return 1'b0;
    end
    entry.sock   = sock;
    entry.tidx   = {st, code};
    entry.text   = {state_word, " ", event_word};
    entry.absent = absent;
    rows.push_back(entry);
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reader
  // ---------------------------------------------------------------------------

  function bit parse_line(string words[$]);
    case (words[0])
      "init": begin
        init_t entry;
        if (words.size() != 5) begin
          return 1'b0;
        end
        entry.name = words[3];
        return field(
            words[1], "s", SOCKETS, entry.sock
        ) && field(
            words[2], "a", N_AGENT, entry.agent
        ) && line_addr(
            words[3], entry.addr
        ) && state(
            words[4], entry.cst
        ) && push_init(
            entry
        );
      end
      "at": begin
        step_t entry;
        if (words.size() != 6) begin
          return 1'b0;
        end
        return number(
            words[1], entry.at
        ) && field(
            words[2], "s", SOCKETS, entry.sock
        ) && field(
            words[3], "a", N_AGENT, entry.agent
        ) && operation(
            words[4], entry.op
        ) && line_addr(
            words[5], entry.addr
        ) && push_step(
            entry
        );
      end
      "hold": begin
        hold_t entry;
        if (words.size() != 5) begin
          return 1'b0;
        end
        return channel(
            words[1], entry.lnk, entry.index
        ) && field(
            words[2], "s", SOCKETS, entry.sock
        ) && number(
            words[3], entry.from
        ) && number(
            words[4], entry.to
        ) && push_hold(
            entry
        );
      end
      "stall": begin
        hold_t entry;
        if (words.size() != 5 || words[1] != "lnk_dat") begin
          return 1'b0;
        end
        entry.lnk   = 1'b1;
        entry.index = int'(VC_DAT);
        return field(
            words[2], "s", SOCKETS, entry.sock
        ) && number(
            words[3], entry.from
        ) && number(
            words[4], entry.to
        ) && push_stall(
            entry
        );
      end
      "quiesce": begin
        quiesce_t entry;
        longint   step;
        if (words.size() != 4) begin
          return 1'b0;
        end
        if (!number(
                words[1], entry.at
            ) || !field(
                words[2], "s", BRIDGES, entry.bridge
            ) || !number(
                words[3], step
            ) || step > 3) begin
          return 1'b0;
        end
        entry.step = int'(step);
        quiesces.push_back(entry);
        return 1'b1;
      end
      "fault": begin
        fault_t entry;
        if (words.size() != 6) begin
          return 1'b0;
        end
        if (!number(
                words[1], entry.at
            ) || !field(
                words[2], "s", BRIDGES, entry.bridge
            ) || !fault_kind(
                words[3], entry
            ) || !line_addr(
                words[5], entry.addr
            )) begin
          return 1'b0;
        end
        if (entry.fresh) begin
          return raw_op(words[4], entry.op) && push_fault(entry);
        end
        return answer_op(words[4], entry.op) && push_fault(entry);
      end
      "homedelay": begin
        delay_t entry;
        longint value;
        if (words.size() != 3 || !line_addr(words[1], entry.addr) || !number(words[2], value)) begin
          return 1'b0;
        end
        entry.cycles = int'(value);
        delays.push_back(entry);
        return 1'b1;
      end
      "unchecked": begin
        rw_addr_t addr;
        if (words.size() != 2 || !line_addr(words[1], addr)) begin
          return 1'b0;
        end
        unchecked.push_back(addr);
        return 1'b1;
      end
      // The line's home holds it poisoned from the start
      "home_poison": begin
        rw_addr_t addr;
        if (words.size() != 2 || !line_addr(words[1], addr)) begin
          return 1'b0;
        end
        home_poison.push_back(addr);
        return 1'b1;
      end
      // The line's home answers its first read of the timeline with ErrRsp,
      // once for each time the line is named
      "home_err": begin
        rw_addr_t addr;
        if (words.size() != 2 || !line_addr(words[1], addr)) begin
          return 1'b0;
        end
        home_err.push_back(addr);
        return 1'b1;
      end
      "poison": begin
        int sock;
        if (words.size() != 2 || !field(words[1], "s", SOCKETS, sock)) begin
          return 1'b0;
        end
        poison[sock] = 1'b1;
        return 1'b1;
      end
      "expect_poison": begin
        int sock;
        if (words.size() != 2 || !field(words[1], "s", SOCKETS, sock)) begin
          return 1'b0;
        end
        poison[sock]          = 1'b1;
        poison_expected[sock] = 1'b1;
        return 1'b1;
      end
      // Exactly this many requesters of the socket completed with an error
      "expect_poison_count": begin
        int     sock;
        longint value;
        if (words.size() != 3 || !field(
                words[1], "s", SOCKETS, sock
            ) || !number(
                words[2], value
            )) begin
          return 1'b0;
        end
        poison[sock]       = 1'b1;
        poison_count[sock] = int'(value);
        return 1'b1;
      end
      "expect_op": begin
        deadline_t entry;
        if (words.size() != 5) begin
          return 1'b0;
        end
        return field(
            words[1], "s", SOCKETS, entry.sock
        ) && field(
            words[2], "a", N_AGENT, entry.agent
        ) && line_addr(
            words[3], entry.addr
        ) && number(
            words[4], entry.by
        ) && push_deadline(
            entry
        );
      end
      "expect_state": begin
        state_t entry;
        if (words.size() != 6) begin
          return 1'b0;
        end
        return number(
            words[1], entry.at
        ) && field(
            words[2], "s", SOCKETS, entry.sock
        ) && field(
            words[3], "a", N_AGENT, entry.agent
        ) && line_addr(
            words[4], entry.addr
        ) && state(
            words[5], entry.cst
        ) && push_state(
            entry
        );
      end
      "expect_victim_snoop": begin
        int sock;
        if (words.size() != 2 || !field(words[1], "s", SOCKETS, sock)) begin
          return 1'b0;
        end
        expect_victim_snoop[sock] = 1'b1;
        return 1'b1;
      end
      "expect_full": begin
        int sock;
        if (words.size() != 3 || !field(words[1], "s", SOCKETS, sock)) begin
          return 1'b0;
        end
        case (words[2])
          "out":   expect_full[sock][KIND_OTRK] = 1'b1;
          "in":    expect_full[sock][KIND_ITRK] = 1'b1;
          default: return 1'b0;
        endcase
        return 1'b1;
      end
      "linkdelay": begin
        longint value;
        if (words.size() != 2 || !number(words[1], value) || value < 1) begin
          return 1'b0;
        end
        link_delay = int'(value);
        return 1'b1;
      end
      "expect_row": begin
        int sock;
        if (words.size() != 4 || !field(words[1], "s", BRIDGES, sock)) begin
          return 1'b0;
        end
        return push_row(sock, words[2], words[3], 1'b0);
      end
      "expect_no_row": begin
        int sock;
        if (words.size() != 4 || !field(words[1], "s", BRIDGES, sock)) begin
          return 1'b0;
        end
        return push_row(sock, words[2], words[3], 1'b1);
      end
      "expect_timeout": begin
        int sock;
        if (words.size() != 2 || !field(words[1], "s", BRIDGES, sock)) begin
          return 1'b0;
        end
        expect_timeout[sock] = 1'b1;
        return 1'b1;
      end
      "expect_way_retry": begin
        int sock;
        if (words.size() != 2 || !field(words[1], "s", BRIDGES, sock)) begin
          return 1'b0;
        end
        expect_way_retry[sock] = 1'b1;
        return 1'b1;
      end
      "expect_snoop_full": begin
        int sock;
        if (words.size() != 3 || !field(words[1], "s", BRIDGES, sock)) begin
          return 1'b0;
        end
        case (words[2])
          "out":   expect_snoop_full[sock][KIND_OTRK] = 1'b1;
          "in":    expect_snoop_full[sock][KIND_ITRK] = 1'b1;
          default: return 1'b0;
        endcase
        return 1'b1;
      end
      "expect_snoop_held": begin
        int sock;
        if (words.size() != 2 || !field(words[1], "s", BRIDGES, sock)) begin
          return 1'b0;
        end
        expect_snoop_held[sock] = 1'b1;
        return 1'b1;
      end
      "expect_owed": begin
        if (words.size() != 2) begin
          return 1'b0;
        end
        return number(words[1], expect_owed);
      end
      "linkdown": begin
        if (words.size() != 2) begin
          return 1'b0;
        end
        return number(words[1], link_down_at);
      end
      // Peer loss that keeps every line checked, with lost data kept as
      // poison at the homes as after a reset of one bridge alone
      "keep_order": begin
        if (words.size() != 1) begin
          return 1'b0;
        end
        keep_order = 1'b1;
        return 1'b1;
      end
      "expect_done": begin
        if (words.size() != 2) begin
          return 1'b0;
        end
        return number(words[1], expect_done);
      end
      default: return 1'b0;
    endcase
  endfunction

  function bit push_init(init_t entry);
    inits.push_back(entry);
    return 1'b1;
  endfunction

  function bit push_step(step_t entry);
    steps.push_back(entry);
    return 1'b1;
  endfunction

  function bit push_deadline(deadline_t entry);
    deadlines.push_back(entry);
    return 1'b1;
  endfunction

  function bit push_state(state_t entry);
    states.push_back(entry);
    return 1'b1;
  endfunction

  function bit push_fault(fault_t entry);
    faults.push_back(entry);
    return 1'b1;
  endfunction

  function bit push_hold(hold_t entry);
    holds.push_back(entry);
    return 1'b1;
  endfunction

  function bit push_stall(hold_t entry);
    stalls.push_back(entry);
    return 1'b1;
  endfunction

  // Time on the timeline when the last hold or stall ends
  function longint holds_end();
    longint last;
    last = 0;
    foreach (holds[entry]) begin
      if (holds[entry].to > last) begin
        last = holds[entry].to;
      end
    end
    foreach (stalls[entry]) begin
      if (stalls[entry].to > last) begin
        last = stalls[entry].to;
      end
    end
    return last;
  endfunction

  // Every line must parse. A line that does not is an error, never skipped.
  function bit load(string file);
    int    fd;
    int    line_no;
    string text;
    string words   [$];
    path = file;
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      ref_m.error($sformatf("case file %s cannot be opened", path));
      return 1'b0;
    end
    line_no = 0;
    while ($fgets(
        text, fd
    ) > 0) begin
      line_no++;
      split(text, words);
      if (words.size() > 0 && !parse_line(words)) begin
        ref_m.error($sformatf("%s:%0d: cannot parse '%s'", path, line_no, words[0]));
      end
    end
    $fclose(fd);
    steps.sort() with (item.at);
    states.sort() with (item.at);
    faults.sort() with (item.at);
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // End checks on the trace
  // ---------------------------------------------------------------------------

  // Each expectation needs the trace port, so without it each one fails
  function void check_trace(rw_tb_trace trc[BRIDGES], bit trace_on);
    foreach (rows[index]) begin
      int hits;
      hits = 0;
      if (trace_on && trc[rows[index].sock].row_hits.exists(int'(rows[index].tidx))) begin
        hits = trc[rows[index].sock].row_hits[int'(rows[index].tidx)];
      end
      $display("s%0d row %s (index %h): %0d transitions", rows[index].sock, rows[index].text,
               rows[index].tidx, hits);
      if (rows[index].absent) begin
        if (!trace_on || hits != 0) begin
          ref_m.error($sformatf(
                      "s%0d: %0d transitions at %s, expected none%s",
                      rows[index].sock,
                      hits,
                      rows[index].text,
                      trace_on ? "" : " (no trace port)"
                      ));
        end
      end else if (hits == 0) begin
        ref_m.error($sformatf(
                    "s%0d: no transition at %s%s",
                    rows[index].sock,
                    rows[index].text,
                    trace_on ? "" : " (no trace port)"
                    ));
      end
    end

    // Trace expectations name a bridge, which on two sockets is the socket
    for (int sock = 0; sock < BRIDGES; sock++) begin
      if (expect_timeout[sock]) begin
        $display("s%0d timeouts %0d, late answers after a timeout %0d", sock,
                 trace_on ? trc[sock].timeouts : 0, trace_on ? trc[sock].late_answers : 0);
        if (!trace_on || trc[sock].timeouts == 0 || trc[sock].late_answers == 0) begin
          ref_m.error($sformatf("s%0d: no timeout was followed by its late answer", sock));
        end
      end
      if (expect_way_retry[sock]) begin
        $display("s%0d requests replayed for lack of a filter way: %0d", sock,
                 trace_on ? trc[sock].way_retries : 0);
        if (!trace_on || trc[sock].way_retries == 0) begin
          ref_m.error($sformatf("s%0d: no request was put back for lack of a filter way", sock));
        end
      end
      if (expect_snoop_held[sock]) begin
        $display("s%0d cycles of a BackInv held behind earlier data headers: %0d", sock,
                 trc[sock].snoop_held);
        if (trc[sock].snoop_held == 0) begin
          ref_m.error($sformatf("s%0d: no BackInv waited behind an earlier data header", sock));
        end
      end
      for (int kind = 0; kind < 2; kind++) begin
        if (expect_snoop_full[sock][kind]) begin
          $display("s%0d snoops taken with every tracker of kind %0d busy: %0d", sock, kind,
                   trace_on ? trc[sock].snoops_full[kind] : 0);
          if (!trace_on || trc[sock].snoops_full[kind] == 0) begin
            ref_m.error(
                $sformatf(
                "s%0d: no snoop was taken while every tracker of kind %0d was busy", sock, kind));
          end
        end
      end
    end
  endfunction

  function bit stalled(int sock, longint t);
    foreach (stalls[entry]) begin
      if (stalls[entry].sock == sock && t >= stalls[entry].from && t < stalls[entry].to) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit held(bit lnk, int index, int sock, longint t);
    foreach (holds[entry]) begin
      if (holds[entry].lnk == lnk && holds[entry].index == index && holds[entry].sock == sock &&
          t >= holds[entry].from && t < holds[entry].to) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

endclass
