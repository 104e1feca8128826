// =============================================================================
// rw_tb_pkg.sv
// Top-level testbench models and reference model
// =============================================================================

package rw_tb_pkg;

  import rw_cfg_pkg::*;
  import rw_pkg::*;

  // ---------------------------------------------------------------------------
  // System layout
  // ---------------------------------------------------------------------------

  // N_SOCK is the two-socket system, and also the two ends of one link. The
  // three-socket build (RW_TB_S3) joins every pair of sockets by a link, with
  // one bridge at each end, so each socket fabric holds two bridges.
  localparam int N_SOCK = 2;
`ifdef RW_TB_S3
  localparam int SOCKETS = 3;
`else
  localparam int SOCKETS = N_SOCK;
`endif
  localparam int LINKS = (SOCKETS == N_SOCK) ? 1 : 3;
  localparam int BRIDGES = 2 * LINKS;
  localparam int N_PORT = SOCKETS - 1;
  localparam int N_AGENT = 4;
  localparam int N_CH = 4;
  localparam int N_VC = 4;

  // Node IDs on each socket fabric. The combiner is the fabric itself,
  // which merges the answers to a bridge broadcast.
  localparam rw_node_t HOME_NODE = 6'd8;
  localparam rw_node_t BRIDGE_NODE = 6'd16;
  localparam rw_node_t COMBINER_NODE = 6'd24;

  // Lines x0..x7 of the case files, and the streaming region
  localparam rw_addr_t XLINE_BASE = 40'h00_0010_0000;
  localparam rw_addr_t RAND_BASE = 40'h00_0020_0000;
  localparam rw_addr_t STREAM_BASE = 40'h00_0100_0000;

  // Testbench receive depth for each bridge transmit channel
  localparam int TB_RX_DEPTH = 8;

  localparam int CLK_PERIOD = 10;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------

  typedef enum int {
    CH_REQ = 0,
    CH_SNP = 1,
    CH_RSP = 2,
    CH_DAT = 3
  } tb_ch_e;

  typedef enum int {
    AOP_RDS   = 0,
    AOP_RDU   = 1,
    AOP_CLU   = 2,
    AOP_WB    = 3,
    AOP_EVICT = 4,
    AOP_STORE = 5,
    AOP_DROP  = 6
  } tb_aop_e;

  localparam int AOP_COUNT = 7;

  // One fabric message. Data travels as the version it encodes and is
  // expanded into beats only at the bridge ports.
  typedef struct {
    tb_ch_e      ch;
    rw_op_e      op;
    rw_addr_t    addr;
    rw_node_t    src;
    rw_node_t    tgt;
    rw_node_t    home;
    rw_fid_t     id;
    rw_fid_t     dbid;
    bit          req_vld;
    rw_node_t    req_node;
    rw_fid_t     req_id;
    rw_cst_e     cst;
    bit          dirty;
    bit          poison;
    bit          fwded;
    bit          owned;
    int unsigned ver;
    bit          ver_ok;
    bit          raw;
    rw_beat_t    beat0;
    rw_beat_t    beat1;
  } tb_msg_t;

  // One agent operation, from a case file or the random generator
  typedef struct {
    int       uid;
    int       sock;
    int       agent;
    tb_aop_e  op;
    rw_addr_t addr;
    longint   t_issue;
  } tb_op_t;

  // Bridge outputs, sampled just before the rising edge
  typedef struct {
    bit                fab_rx_crd[N_CH];
    bit                fab_tx_req_vld;
    rw_fab_req_t       fab_tx_req;
    bit                fab_tx_snp_vld;
    rw_fab_snp_t       fab_tx_snp;
    bit                fab_tx_rsp_vld;
    rw_fab_rsp_t       fab_tx_rsp;
    bit                fab_tx_dat_vld;
    rw_fab_dat_t       fab_tx_dat;
    bit                lnk_tx_hdr_vld;
    rw_hflit_t         lnk_tx_hdr;
    bit                lnk_tx_dat_vld;
    logic [FLIT_W-1:0] lnk_tx_dat;
    rw_dtag_t          lnk_tx_dtag;
  } tb_bout_t;

  // Bridge inputs, driven after the falling edge
  typedef struct {
    bit                fab_rx_req_vld;
    rw_fab_req_t       fab_rx_req;
    bit                fab_rx_snp_vld;
    rw_fab_snp_t       fab_rx_snp;
    bit                fab_rx_rsp_vld;
    rw_fab_rsp_t       fab_rx_rsp;
    bit                fab_rx_dat_vld;
    rw_fab_dat_t       fab_rx_dat;
    bit                fab_tx_crd[N_CH];
    bit                lnk_tx_hdr_rdy;
    bit                lnk_tx_dat_rdy;
    bit                lnk_rx_hdr_vld;
    rw_hflit_t         lnk_rx_hdr;
    bit                lnk_rx_dat_vld;
    logic [FLIT_W-1:0] lnk_rx_dat;
    rw_dtag_t          lnk_rx_dtag;
  } tb_bin_t;

  // ---------------------------------------------------------------------------
  // System shape
  // ---------------------------------------------------------------------------

  // Lines are interleaved over the sockets by line address
  function automatic int home_of(rw_addr_t addr);
    return int'(addr % rw_addr_t'(SOCKETS));
  endfunction

  // Link k joins the sockets below, bridge 2k sitting in the first and
  // bridge 2k+1 in the second. Bridge messages (s<n>) give the bridge
  // number, which on two sockets is the socket number.
  function automatic int link_sock(int link, int side);
    case (link)
      0:       return side;
      1:       return (side == 0) ? 0 : 2;
      default: return (side == 0) ? 1 : 2;
    endcase
  endfunction

  function automatic int bridge_sock(int bridge);
    return link_sock(bridge / 2, bridge % 2);
  endfunction

  function automatic int bridge_peer(int bridge);
    return link_sock(bridge / 2, 1 - bridge % 2);
  endfunction

  function automatic int bridge_of(int sock, int peer);
    for (int bridge = 0; bridge < BRIDGES; bridge++) begin
      if (bridge_sock(bridge) == sock && bridge_peer(bridge) == peer) begin
        return bridge;
      end
    end
    return -1;
  endfunction

  // Each bridge of a socket has its own node, numbered by its link, so both
  // bridges of the two-socket system are BRIDGE_NODE
  function automatic rw_node_t bridge_node(int bridge);
    return BRIDGE_NODE + rw_node_t'(bridge / 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic rw_addr_t xline(int index);
    return XLINE_BASE + rw_addr_t'(index);
  endfunction

  function automatic string cst_name(rw_cst_e cst);
    case (cst)
      CST_I:   return "I";
      CST_S:   return "S";
      CST_E:   return "E";
      CST_O:   return "O";
      CST_M:   return "M";
      default: return "?";
    endcase
  endfunction

  function automatic string aop_name(tb_aop_e op);
    case (op)
      AOP_RDS:   return "rds";
      AOP_RDU:   return "rdu";
      AOP_CLU:   return "clu";
      AOP_WB:    return "wb";
      AOP_EVICT: return "evict";
      AOP_STORE: return "store";
      default:   return "drop";
    endcase
  endfunction

  function automatic bit cst_valid(rw_cst_e cst);
    return cst != CST_I;
  endfunction

  function automatic bit cst_dirty(rw_cst_e cst);
    return (cst == CST_M) || (cst == CST_O);
  endfunction

  function automatic bit cst_owner(rw_cst_e cst);
    return (cst == CST_M) || (cst == CST_E) || (cst == CST_O);
  endfunction

  // A data beat carries its version, the beat number and the low line
  // address bits in each 64-bit word, so a beat from the wrong line, beat or
  // write is caught on decode.
  function automatic rw_beat_t enc_beat(rw_addr_t addr, int unsigned ver, bit beat);
    rw_beat_t data;
    for (int word = 0; word < BEAT_W / 64; word++) begin
      data[word*64+:64] = {ver, 8'(word) ^ {7'd0, beat}, addr[23:0] ^ 24'(addr >> 24)};
    end
    return data;
  endfunction

  function automatic bit dec_beat(rw_addr_t addr, bit beat, rw_beat_t data,
                                  output int unsigned ver);
    ver = data[63:32];
    return enc_beat(addr, ver, beat) == data;
  endfunction

  function automatic tb_msg_t empty_msg();
    tb_msg_t msg;
    msg.ch       = CH_REQ;
    msg.op       = OP_NOP;
    msg.addr     = '0;
    msg.src      = '0;
    msg.tgt      = '0;
    msg.id       = '0;
    msg.dbid     = '0;
    msg.req_vld  = 1'b0;
    msg.req_node = '0;
    msg.req_id   = '0;
    msg.cst      = CST_I;
    msg.dirty    = 1'b0;
    msg.poison   = 1'b0;
    msg.fwded    = 1'b0;
    msg.owned    = 1'b0;
    msg.ver      = 0;
    msg.ver_ok   = 1'b0;
    msg.raw      = 1'b0;
    msg.beat0    = '0;
    msg.beat1    = '0;
    return msg;
  endfunction

  // Beats taken from a bridge port are checked once the receiver knows the
  // line, because data messages carry no address
  function automatic void decode_data(ref tb_msg_t msg, input rw_addr_t addr);
    int unsigned ver0;
    int unsigned ver1;
    bit          ok0;
    bit          ok1;
    if (!msg.raw) begin
      return;
    end
    ok0        = dec_beat(addr, 1'b0, msg.beat0, ver0);
    ok1        = dec_beat(addr, 1'b1, msg.beat1, ver1);
    msg.addr   = addr;
    msg.ver    = ver0;
    msg.ver_ok = ok0 && ok1 && (ver0 == ver1);
    msg.raw    = 1'b0;
  endfunction

  function automatic int unsigned urand_range(int unsigned low, int unsigned high);
    if (high <= low) begin
      return low;
    end
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic bit chance_per_mille(int unsigned rate);
    return ($urandom % 1000) < rate;
  endfunction

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------

  typedef class rw_tb_socket;

  `include "rw_tb_ref.svh"
  `include "rw_tb_agent.svh"
  `include "rw_tb_home.svh"
  `include "rw_tb_socket.svh"
  `include "rw_tb_link.svh"
  `include "rw_tb_trace.svh"
  `include "rw_tb_case.svh"
  `include "rw_tb_env.svh"

endpackage
