# =============================================================================
# rw_budget.tcl
# Port shares of the unit layouts
# =============================================================================

# A path between two units has the cycle less the setup uncertainty
# (1,826 ps). It is split into a share for the driving port and a share for
# the receiving port, and a unit run sets the delay of each port to 1,826 ps
# less its own share. The wire margin is kept out of every pair for the
# route between the two units, so the two shares add up to at most
# 1,800 ps. The unit runs already load each output with that route and
# drive each input through a buffer (constraint file), so the margin covers
# the resistance of the route, which a lumped load leaves out.
#
# An output takes the slow-corner arrival at the port in synthesis of the
# reduced top, plus 150 ps for placement, rounded up to 10 ps. Where an
# input reaches the output in the same cycle, the arrival counts from the
# share of the unit driving that input. An input takes 1,800 ps less the
# largest share among its drivers. Ports of the block keep the external
# budget (block).
#
# The filter read address of the engine keeps 10 ps instead of 150 ps. The
# filter needs about 1,030 ps behind its port before placement, most of it
# on one unbuffered net to 16 macro pins, which placement buffers.
#
# The read data of the data buffer takes 600 ps from its layout, where the
# macro read reaches the port at about 545 ps against 400 ps before
# placement. Both receivers register the data within about 80 ps.
#
# The first row that matches a unit and port applies. Each unit lists the
# ports that differ from its most common output and input shares, followed
# by those two.

set rw_wire_margin 26

set rw_port_shares {
  # Block ports and reset
  *          i_rst_n              block
  rw_fab_if  i_rx_*               block
  rw_fab_if  o_rx_*               block
  rw_fab_if  o_tx_*               block
  rw_fab_if  i_tx_*               block
  rw_lnk_if  o_tx_*               block
  rw_lnk_if  i_tx_*               block
  rw_lnk_if  i_rx_*               block
  rw_csr     i_psel               block
  rw_csr     i_penable            block
  rw_csr     i_pwrite             block
  rw_csr     i_paddr              block
  rw_csr     i_pwdata             block
  rw_csr     o_prdata             block
  rw_csr     o_pready             block
  rw_csr     o_pslverr            block
  rw_csr     o_irq                block
  rw_csr     i_lnk_up             block
  rw_pe      i_lnk_up             block

  # Tracker kind register of the top level, which selects the read entry
  glue       trk_rd_kind_r          300

  # rw_cfl
  rw_cfl     o_cmp_hit              340
  rw_cfl     o_cmp_holder           360
  rw_cfl     o_cmp_stale            340
  rw_cfl     o_cmp_woke             340
  rw_cfl     o_list_busy            470
  rw_cfl     o_wake_req_moved       670
  rw_cfl     o_wake_req_trk         260
  rw_cfl     o_wake_snp_trk         260
  rw_cfl     i_cmp_addr             760
  rw_cfl     i_cmp_vld              700
  rw_cfl     i_frel_trk             880
  rw_cfl     i_frel_vld             930
  rw_cfl     i_op_addr             1510
  rw_cfl     i_op_ins              1520
  rw_cfl     i_op_ins_holder       1520
  rw_cfl     i_op_on_trk           1520
  rw_cfl     i_op_trk              1510
  rw_cfl     i_op_vld              1270
  rw_cfl     i_oq_room             1520
  rw_cfl     i_wake_req_pop         680
  rw_cfl     i_wake_snp_pop         780
  rw_cfl     o_*                    250
  rw_cfl     i_*                   1550

  # rw_csr
  rw_csr     o_en                   340
  rw_csr     o_tbl_re              1000
  rw_csr     o_tbl_waddr            290
  rw_csr     o_tbl_wdata            740
  rw_csr     o_tbl_we              1040
  rw_csr     i_busy                1330
  rw_csr     i_err_addr            1510
  rw_csr     i_err_code            1520
  rw_csr     i_err_tidx            1520
  rw_csr     i_err_trk             1510
  rw_csr     i_err_vld             1270
  rw_csr     i_sf_init_busy        1550
  rw_csr     i_slot_used           1540
  # Only registered here, within about 150 ps in the unit layout, so the engine takes the rest
  rw_csr     i_tbl_rdata           1040
  rw_csr     i_to_trk               720
  rw_csr     i_to_vld               720
  rw_csr     o_*                    260
  rw_csr     i_*                   1360

  # rw_dbuf
  rw_dbuf    o_fr_data              600
  rw_dbuf    o_fr_gnt              1550
  rw_dbuf    o_free_id              260
  rw_dbuf    o_lr_data              600
  rw_dbuf    o_lr_gnt              1400
  rw_dbuf    o_used                 260
  rw_dbuf    i_alloc_cls            520
  rw_dbuf    i_alloc_two            580
  rw_dbuf    i_alloc_vld            680
  rw_dbuf    i_efree_id            1520
  rw_dbuf    i_efree_vld           1270
  rw_dbuf    i_fr_free              940
  rw_dbuf    i_fr_slot              910
  rw_dbuf    i_fr_vld               790
  rw_dbuf    i_fw_slot             1520
  rw_dbuf    i_fw_vld              1510
  rw_dbuf    i_lr_beat             1540
  rw_dbuf    i_lr_slot             1370
  rw_dbuf    i_lr_vld              1240
  rw_dbuf    o_*                    250
  rw_dbuf    i_*                   1550

  # rw_fab_if
  rw_fab_if  o_dat_vld              260
  rw_fab_if  o_dbr_free             860
  rw_fab_if  o_dbr_slot             890
  rw_fab_if  o_dbr_vld             1010
  rw_fab_if  o_dbw_beat             250
  rw_fab_if  o_dbw_data             250
  rw_fab_if  o_dbw_vld              290
  rw_fab_if  o_park_rdy             500
  rw_fab_if  o_req_vld              250
  rw_fab_if  o_rsp_vld              260
  rw_fab_if  o_snp_vld              250
  rw_fab_if  i_dbr_beat            1550
  rw_fab_if  i_dbr_data            1200
  rw_fab_if  i_dbr_dvld            1550
  rw_fab_if  i_dbr_gnt              250
  rw_fab_if  i_node_id             1540
  rw_fab_if  i_oq_msg              1140
  rw_fab_if  i_oq_vld              1230
  rw_fab_if  i_park_id             1520
  rw_fab_if  i_park_node           1520
  rw_fab_if  i_park_vld             940
  rw_fab_if  i_rsp_pop              620
  rw_fab_if  o_*                    280
  rw_fab_if  i_*                    680

  # rw_itrk
  rw_itrk    o_avail                290
  rw_itrk    o_esc                  250
  rw_itrk    o_frel                 250
  rw_itrk    o_idle                 440
  rw_itrk    o_pl_trk               270
  rw_itrk    o_pl_vld               250
  rw_itrk    o_rd_ent               370
  rw_itrk    o_rd_epoch             370
  rw_itrk    o_to_trk               330
  rw_itrk    i_alloc                680
  rw_itrk    i_arr_trk              820
  rw_itrk    i_arr_vld              800
  rw_itrk    i_esc_limit           1540
  rw_itrk    i_free_trk            1510
  rw_itrk    i_free_vld            1320
  rw_itrk    i_frel_trk             850
  rw_itrk    i_frel_vld             900
  rw_itrk    i_peer_lost           1540
  rw_itrk    i_pl_pop               680
  rw_itrk    i_rd_to               1050
  rw_itrk    i_rd_to_offer          700
  rw_itrk    i_rd_to_trk           1340
  rw_itrk    i_rd_trk               580
  rw_itrk    i_rd_vld               570
  rw_itrk    i_ret_trk             1510
  rw_itrk    i_ret_vld             1270
  rw_itrk    i_arr_clr_*           1550
  rw_itrk    i_st_vld              1420
  rw_itrk    i_to_epoch            1540
  rw_itrk    i_to_limit            1540
  rw_itrk    i_to_pop               720
  rw_itrk    i_wr_vld              1270
  rw_itrk    o_*                    260
  rw_itrk    i_*                   1520

  # rw_lnk_if
  rw_lnk_if  o_arr_trk              980
  rw_lnk_if  o_arr_vld             1000
  rw_lnk_if  o_dat_evt              630
  rw_lnk_if  o_dat_vld              290
  rw_lnk_if  o_dbr_beat             260
  rw_lnk_if  o_dbr_slot             430
  rw_lnk_if  o_dbr_vld              560
  rw_lnk_if  o_pk_rdy              1210
  rw_lnk_if  o_rel                  650
  rw_lnk_if  o_rel_vld              460
  rw_lnk_if  o_req_evt              530
  rw_lnk_if  o_req_vld              290
  rw_lnk_if  o_rsp_evt              600
  rw_lnk_if  o_rsp_vld              290
  rw_lnk_if  o_snp_evt              520
  rw_lnk_if  o_snp_vld              290
  rw_lnk_if  i_dbr_data            1200
  rw_lnk_if  i_dbr_gnt              400
  rw_lnk_if  i_peer_lost           1540
  rw_lnk_if  i_pk_msg              1520
  rw_lnk_if  i_pk_vld              1110
  rw_lnk_if  i_rel_pop              840
  rw_lnk_if  i_snp_pop              780
  rw_lnk_if  o_*                    250
  rw_lnk_if  i_*                    680

  # rw_otrk
  rw_otrk    o_esc                  250
  rw_otrk    o_frel                 250
  rw_otrk    o_idle                 440
  rw_otrk    o_rd_ent               370
  rw_otrk    o_rd_epoch             370
  rw_otrk    o_to_epoch             250
  rw_otrk    i_alloc                680
  rw_otrk    i_arr_trk              820
  rw_otrk    i_arr_vld              800
  rw_otrk    i_esc_limit           1540
  rw_otrk    i_free_trk            1510
  rw_otrk    i_free_vld            1320
  rw_otrk    i_frel_trk             850
  rw_otrk    i_frel_vld             900
  rw_otrk    i_peer_lost           1540
  rw_otrk    i_pl_pop               680
  rw_otrk    i_rd_to               1050
  rw_otrk    i_rd_to_offer          700
  rw_otrk    i_rd_to_trk           1340
  rw_otrk    i_rd_trk               580
  rw_otrk    i_rd_vld               570
  rw_otrk    i_ret_trk             1510
  rw_otrk    i_ret_vld             1270
  rw_otrk    i_arr_clr_*           1550
  rw_otrk    i_st_vld              1420
  rw_otrk    i_to_epoch            1540
  rw_otrk    i_to_limit            1540
  rw_otrk    i_to_pop               720
  rw_otrk    i_wr_vld              1270
  rw_otrk    o_*                    260
  rw_otrk    i_*                   1520

  # rw_pe
  rw_pe      o_busy                 470
  rw_pe      o_cfl_addr             290
  rw_pe      o_cfl_frel_trk         920
  rw_pe      o_cfl_frel_vld         870
  rw_pe      o_cfl_park             250
  rw_pe      o_cfl_park_line        250
  rw_pe      o_cfl_park_run         250
  rw_pe      o_cfl_rel              250
  rw_pe      o_cfl_claim            250
  rw_pe      o_cfl_moved            250
  rw_pe      o_cfl_resend           250
  rw_pe      o_cfl_trk              290
  rw_pe      o_cfl_vld              530
  rw_pe      o_cfl_wait             250
  rw_pe      o_cfl_wkp              250
  rw_pe      o_cmp_addr            1040
  rw_pe      o_cmp_vld             1100
  rw_pe      o_err_addr             290
  rw_pe      o_err_trk              290
  rw_pe      o_err_vld              530
  rw_pe      o_fab_dat_pop         1120
  rw_pe      o_fab_req_pop         1120
  rw_pe      o_fab_rsp_pop         1180
  rw_pe      o_fab_snp_pop         1120
  rw_pe      o_itrk_pl_pop         1120
  rw_pe      o_itrk_rd_offer       1100
  rw_pe      o_itrk_rd_vld         1230
  rw_pe      o_itrk_to_pop         1080
  rw_pe      o_lnk_dat_pop         1120
  rw_pe      o_lnk_req_pop         1120
  rw_pe      o_lnk_rsp_pop         1120
  rw_pe      o_lnk_snp_pop         1020
  rw_pe      o_lrel_pop             960
  rw_pe      o_oq_msg               660
  rw_pe      o_oq_vld               570
  rw_pe      o_otrk_pl_pop         1120
  rw_pe      o_otrk_rd_offer       1100
  rw_pe      o_otrk_rd_vld         1230
  rw_pe      o_otrk_to_pop         1080
  rw_pe      o_park_vld             860
  rw_pe      o_sf_rd_addr           930
  rw_pe      o_sf_rd_vld           1130
  rw_pe      o_sf_wr_vld            480
  rw_pe      o_slot_alloc_cls      1280
  rw_pe      o_slot_alloc_two      1220
  rw_pe      o_slot_alloc_vld      1120
  rw_pe      o_slot_free_vld        530
  # The read multiplexer of the eight table RAM macros missed 510 ps by up to 72 ps, and
  # the register block needs little of the path
  rw_pe      o_tbl_rdata            760
  rw_pe      o_trk_alloc           1120
  rw_pe      o_trk_free_trk         290
  rw_pe      o_trk_free_vld         480
  rw_pe      o_trk_frel_trk         950
  rw_pe      o_trk_frel_vld         900
  rw_pe      o_trk_rd_to            750
  rw_pe      o_trk_rd_to_trk        460
  rw_pe      o_trk_rd_trk          1220
  rw_pe      o_trk_rd_vld          1090
  rw_pe      o_trk_ret_trk          290
  rw_pe      o_trk_ret_vld          530
  rw_pe      o_arr_clr_*            250
  rw_pe      o_trk_st_vld           380
  rw_pe      o_trk_wr_vld           530
  rw_pe      o_wake_req_pop        1120
  rw_pe      o_wake_snp_pop        1020
  rw_pe      i_cfl_busy            1330
  rw_pe      i_cmp_hit             1460
  rw_pe      i_cmp_holder          1440
  rw_pe      i_cmp_stale           1460
  rw_pe      i_cmp_woke            1460
  rw_pe      i_en                  1460
  rw_pe      i_esc_agent           1550
  rw_pe      i_esc_home            1550
  rw_pe      i_fab_dat_evt         1520
  rw_pe      i_fab_req_evt         1520
  rw_pe      i_fab_req_vld         1550
  rw_pe      i_fab_rsp_evt         1520
  rw_pe      i_fab_snp_evt         1520
  rw_pe      i_fab_snp_vld         1550
  rw_pe      i_itrk_pl_trk         1530
  rw_pe      i_itrk_pl_vld         1550
  rw_pe      i_itrk_to_trk         1470
  rw_pe      i_lnk_dat_evt         1170
  rw_pe      i_lnk_dat_vld         1510
  rw_pe      i_lnk_req_evt         1270
  rw_pe      i_lnk_req_vld         1510
  rw_pe      i_lnk_rsp_evt         1200
  rw_pe      i_lnk_rsp_vld         1510
  rw_pe      i_lnk_snp_evt         1280
  rw_pe      i_lnk_snp_vld         1510
  rw_pe      i_lrel                1150
  rw_pe      i_lrel_vld            1340
  rw_pe      i_oq_afull            1520
  rw_pe      i_otrk_to_epoch       1550
  rw_pe      i_park_rdy            1300
  rw_pe      i_sf_alloc_ent         630
  rw_pe      i_sf_alloc_ok          980
  rw_pe      i_sf_alloc_vic         950
  rw_pe      i_sf_alloc_way         790
  rw_pe      i_sf_hit               860
  rw_pe      i_sf_hit_ent           870
  rw_pe      i_sf_hit_way           850
  rw_pe      i_sf_rd_rdy           1280
  rw_pe      i_slot_avail1         1550
  rw_pe      i_slot_avail2         1550
  rw_pe      i_tbl_re               800
  rw_pe      i_tbl_waddr           1510
  rw_pe      i_tbl_wdata           1060
  rw_pe      i_tbl_we               760
  rw_pe      i_trk_avail           1510
  rw_pe      i_trk_frel            1550
  rw_pe      i_trk_rd_ent          1430
  rw_pe      i_trk_rd_epoch        1430
  rw_pe      i_wake_req_moved      1130
  rw_pe      i_wake_req_resend     1550
  rw_pe      i_wake_req_vld        1550
  rw_pe      i_wake_snp_vld        1550
  rw_pe      o_*                    280
  rw_pe      i_*                   1540

  # rw_sf
  rw_sf      o_alloc_ent           1170
  rw_sf      o_alloc_vic            850
  rw_sf      o_alloc_way           1010
  rw_sf      o_hit                  940
  rw_sf      o_hit_ent              930
  rw_sf      o_hit_way              950
  rw_sf      o_init_busy            250
  rw_sf      o_rd_rdy               520
  rw_sf      i_rd_addr              870
  rw_sf      i_rd_vld               670
  rw_sf      i_wr_vld              1320
  rw_sf      o_*                    820
  rw_sf      i_*                   1520

  # rw_vca
  rw_vca     o_pk_vld               690
  rw_vca     i_oq_msg              1140
  rw_vca     i_oq_vld              1230
  rw_vca     i_peer_lost           1540
  rw_vca     i_pk_rdy               590
  rw_vca     o_*                    280
  rw_vca     i_*                   1550
}

# Share of one unit port, or nothing when no row matches
proc rw_port_share {unit port} {
  foreach line [split $::rw_port_shares "\n"] {
    set row [string trim $line]
    if {$row eq "" || [string index $row 0] eq "#"} {
      continue
    }
    lassign $row pattern_unit pattern_port share
    if {[string match $pattern_unit $unit] && [string match $pattern_port $port]} {
      return $share
    }
  }
  return {}
}
