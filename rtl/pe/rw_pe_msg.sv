// =============================================================================
// rw_pe_msg.sv
// Engine message builder for one table row
// =============================================================================

module rw_pe_msg
  import rw_cfg_pkg::*;
  import rw_pkg::*;
  import rw_pe_pkg::*;
(
  input logic           i_row_ok,
  input rw_tmsg_t [1:0] i_tmsg,
  input rw_trk_t        i_trk,
  input rw_addr_t       i_line,
  input rw_addr_t       i_lnk_line,

  // Event and tracker fields
  input rw_cst_e                i_evt_cst,
  input logic                   i_evt_dirty,
  input logic                   i_evt_poison,
  input rw_cst_e                i_cst,
  input logic                   i_dirty,
  input logic                   i_poison,
  input logic                   i_vpoison,
  input rw_node_t               i_req_node,
  input rw_fid_t                i_req_id,
  input rw_node_t               i_aux_node,
  input rw_fid_t                i_aux_id,
  input rw_slot_t               i_slot,
  input rw_slot_t               i_vslot,
  input rw_tag_t                i_vtag,
  input rw_node_t               i_home_node,
  input rw_fid_t                i_home_id,
  input logic     [ LTRK_W-1:0] i_peer_trk,
  input logic     [LSLOT_W-1:0] i_peer_slot,

  // Messages
  output logic     [1:0] o_vld,
  output rw_omsg_t [1:0] o_msg,
  output logic     [1:0] o_rd_slot,
  output logic     [1:0] o_rd_vslot,
  output logic     [1:0] o_rd_frees,
  output logic           o_no_grant
);

  logic [LTRK_W-1:0] own_ltrk;
  logic              fwd_data;
  logic [       1:0] vslot_data;
  logic [       1:0] grant_trk;
  logic              no_grant;
  logic [       1:0] comp_ack;

  assign own_ltrk = LTRK_W'(i_trk);

  // A snoop response that goes with forwarded data reports the forward
  assign fwd_data = ((i_tmsg[0].dst == OQ_FAB_DAT) && (i_tmsg[0].var_ == 2'd2)) ||
                    ((i_tmsg[1].dst == OQ_FAB_DAT) && (i_tmsg[1].var_ == 2'd2));

  // Victim-slot data and link grants of the stored state
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      vslot_data[i] = (i_tmsg[i].dst == OQ_FAB_DAT) && (i_tmsg[i].var_ == 2'd3);
      grant_trk[i]  = grants_stored(i_tmsg[i]);
    end
  end

  // A stored state I is the saved ErrRsp of the local home, which granted
  // nothing. The grant goes to the peer as a poisoned ErrRsp, and the home's
  // CompAck is not sent.
  assign no_grant   = (|grant_trk) && (i_cst == CST_I);
  assign o_no_grant = no_grant;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      comp_ack[i]   = (i_tmsg[i].dst == OQ_FAB_RSP) && (i_tmsg[i].var_ == 2'd2);
      o_vld[i]      = i_row_ok && (i_tmsg[i].dst != OQ_NONE) && !(no_grant && comp_ack[i]);
      o_msg[i]      = '0;

      o_msg[i].dst  = i_tmsg[i].dst;
      o_msg[i].op   = i_tmsg[i].op;
      o_msg[i].addr = i_line;

      // State source
      case (i_tmsg[i].st)
        MST_EVT: begin
          o_msg[i].cst   = i_evt_cst;
          o_msg[i].dirty = i_evt_dirty;
        end
        MST_I:   o_msg[i].cst = CST_I;
        MST_S:   o_msg[i].cst = CST_S;
        MST_E:   o_msg[i].cst = CST_E;
        MST_O:   o_msg[i].cst = CST_O;
        MST_M:   o_msg[i].cst = CST_M;
        MST_TRK: begin
          o_msg[i].cst   = i_cst;
          o_msg[i].dirty = i_dirty;
        end
        default: o_msg[i].cst = CST_I;
      endcase
      // A grant that other copies in the peer must survive is not exclusive
      if ((i_tmsg[i].dst == OQ_LNK_DAT) && (i_tmsg[i].var_ == 2'd2)) begin
        o_msg[i].cst = cst_shared(o_msg[i].cst);
      end

      // Snooped-out data is always dirty, and so is data in state M or O.
      // WrData built with state I is the stale writeback of a line whose
      // data a snoop already took.
      o_msg[i].dirty  = o_msg[i].dirty || (i_tmsg[i].op == OP_SNP_RSP_DATA) ||
                        ((i_tmsg[i].op == OP_WR_DATA) && (o_msg[i].cst != CST_I)) ||
                        (((i_tmsg[i].dst == OQ_FAB_DAT) || (i_tmsg[i].dst == OQ_LNK_DAT)) &&
                         ((o_msg[i].cst == CST_M) || (o_msg[i].cst == CST_O)));
      // The saved poison came with the request's own data, and the victim's
      // poison with the peer's answer. WrData in state I carries no data.
      o_msg[i].poison = (i_tmsg[i].st == MST_PSN) || i_evt_poison ||
                        (vslot_data[i] ? (i_vpoison && !((i_tmsg[i].op == OP_WR_DATA) &&
                                                        (o_msg[i].cst == CST_I))) : i_poison);

      // Queue and variant
      case (i_tmsg[i].dst)
        OQ_FAB_REQ: begin
          if (i_tmsg[i].var_ == 2'd1) begin
            o_msg[i].addr = {i_vtag, addr_set(i_line)};
            o_msg[i].id   = bridge_id(i_vslot, i_trk);
          end else begin
            o_msg[i].id = bridge_id(i_slot, i_trk);
          end
        end
        OQ_FAB_SNP: begin
          o_msg[i].id = bridge_id(i_slot, i_trk);
          if (i_tmsg[i].var_ == 2'd1) begin
            o_msg[i].req_vld  = 1'b1;
            o_msg[i].req_node = i_req_node;
            o_msg[i].req_id   = i_req_id;
          end
        end
        OQ_FAB_RSP: begin
          case (i_tmsg[i].var_)
            2'd1: begin
              o_msg[i].tgt   = i_req_node;
              o_msg[i].id    = i_req_id;
              o_msg[i].fwded = fwd_data;
            end
            2'd2: begin
              o_msg[i].tgt = i_home_node;
              o_msg[i].id  = i_home_id;
            end
            default: begin
              o_msg[i].tgt  = i_req_node;
              o_msg[i].id   = i_req_id;
              o_msg[i].dbid = bridge_id(i_slot, i_trk);
            end
          endcase
        end
        OQ_FAB_DAT: begin
          o_msg[i].dat_vld = 1'b1;
          o_msg[i].lslot   = i_slot;
          case (i_tmsg[i].var_)
            2'd1: begin
              o_msg[i].tgt = i_home_node;
              o_msg[i].id  = i_home_id;
            end
            2'd2: begin
              o_msg[i].tgt      = i_aux_node;
              o_msg[i].id       = i_aux_id;
              o_msg[i].dbid     = i_req_id;
              o_msg[i].req_vld  = 1'b1;
              o_msg[i].req_node = i_req_node;
            end
            // The victim slot, to the home after its WrGo or to the home
            // that snooped the victim
            2'd3: begin
              if (i_tmsg[i].op == OP_SNP_RSP_DATA) begin
                o_msg[i].tgt = i_req_node;
                o_msg[i].id  = i_req_id;
              end else begin
                o_msg[i].tgt = i_home_node;
                o_msg[i].id  = i_home_id;
              end
              o_msg[i].lslot = i_vslot;
              // WrData in state I follows a snoop that took the victim data
              // and freed the slot with its read. The home discards it, so it
              // goes as blank beats without poison.
              if ((i_tmsg[i].op == OP_WR_DATA) && (o_msg[i].cst == CST_I)) begin
                o_msg[i].lslot = NO_SLOT;
              end else if (i_vslot == NO_SLOT) begin
                // A tracker gives back its victim slot at peer loss when the
                // victim's answer never came, so its victim data is poisoned
                // and sent as blank beats.
                o_msg[i].poison = 1'b1;
              end
            end
            default: begin
              o_msg[i].tgt  = i_req_node;
              o_msg[i].id   = i_req_id;
              o_msg[i].dbid = bridge_id(i_slot, i_trk);
            end
          endcase
          // Poisoned fabric data is sent as blank beats. These rows run after
          // peer loss, when the slot may never have been written, and a read
          // of it would wait forever.
          if (i_tmsg[i].st == MST_PSN) begin
            o_msg[i].lslot = NO_SLOT;
          end
        end
        OQ_LNK_REQ: begin
          o_msg[i].addr    = i_lnk_line;
          o_msg[i].src_trk = own_ltrk;
          o_msg[i].rslot   = LSLOT_W'(i_slot);
          o_msg[i].nh      = i_tmsg[i].var_ == 2'd1;
        end
        OQ_LNK_SNP: begin
          o_msg[i].addr    = i_lnk_line;
          o_msg[i].src_trk = own_ltrk;
          o_msg[i].rslot   = LSLOT_W'(i_slot);
        end
        OQ_LNK_RSP: begin
          o_msg[i].addr    = i_lnk_line;
          o_msg[i].dst_trk = i_peer_trk;
          o_msg[i].src_trk = own_ltrk;
          if (i_tmsg[i].var_ == 2'd1) begin
            o_msg[i].rslot = LSLOT_W'(i_slot);
          end
        end
        OQ_LNK_DAT: begin
          o_msg[i].addr    = i_lnk_line;
          o_msg[i].dst_trk    = i_peer_trk;
          o_msg[i].src_trk    = own_ltrk;
          o_msg[i].rslot      = i_peer_slot;
          o_msg[i].lslot      = i_slot;
          o_msg[i].dat_vld    = 1'b1;
          o_msg[i].free_after = i_tmsg[i].var_ == 2'd0;
        end
        default: begin
          o_msg[i].dst = OQ_NONE;
        end
      endcase

      if (no_grant && grant_trk[i]) begin
        o_msg[i]         = '0;
        o_msg[i].dst     = OQ_LNK_RSP;
        o_msg[i].op      = OP_ERR_RSP;
        o_msg[i].addr    = i_lnk_line;
        o_msg[i].cst     = CST_I;
        o_msg[i].poison  = 1'b1;
        o_msg[i].dst_trk = i_peer_trk;
        o_msg[i].src_trk = own_ltrk;
      end

      o_rd_slot[i]  = o_msg[i].dat_vld && (o_msg[i].lslot == i_slot) && !vslot_data[i];
      o_rd_vslot[i] = o_msg[i].dat_vld && vslot_data[i] && (o_msg[i].lslot != NO_SLOT);
      o_rd_frees[i] = o_msg[i].free_after;
    end
  end

endmodule
