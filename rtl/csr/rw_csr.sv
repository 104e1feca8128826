// =============================================================================
// rw_csr.sv
// APB registers, table window, quiesce and error log
// =============================================================================

module rw_csr
  import rw_cfg_pkg::*;
  import rw_pkg::*;
  import rw_csr_pkg::*;
  import rw_pe_pkg::row_refused;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB3 slave
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq,

    // Configuration
    output rw_node_t        o_node_id,
    output logic            o_en,
    output logic            o_peer_absent,
    output logic     [ 1:0] o_qsc_step,
    output logic     [15:0] o_to_epoch,
    output logic     [ 3:0] o_to_limit,
    output logic     [ 3:0] o_esc_limit,

    // Table window
    output logic              o_tbl_we,
    output logic [TIDX_W-1:0] o_tbl_waddr,
    output logic [ TBL_W-1:0] o_tbl_wdata,
    output logic              o_tbl_re,
    output logic [TIDX_W-1:0] o_tbl_raddr,
    input  logic [ TBL_W-1:0] i_tbl_rdata,

    // Status
    input logic                i_busy,
    input logic                i_otrk_idle,
    input logic                i_itrk_req_idle,
    input logic                i_itrk_idle,
    input logic                i_sf_init_busy,
    input logic [SLOT_IDX_W:0] i_slot_used,

    // Errors and peer loss
    input  logic           i_err_vld,
    input  logic     [3:0] i_err_code,
    input  rw_tidx_t       i_err_tidx,
    input  rw_trk_t        i_err_trk,
    input  rw_addr_t       i_err_addr,
    input  logic           i_to_vld,
    input  rw_trk_t        i_to_trk,
    input  logic           i_lnk_up,
    output logic           o_peer_lost
);

  // ---------------------------------------------------------------------------
  // Local widths
  // ---------------------------------------------------------------------------

  localparam int SETTLE_W = $clog2(QSC_SETTLE_CYCLES + 1);
  localparam int TBL_HALF = TBL_W / 2;
  localparam int N_ERR = 4;

  localparam logic [SETTLE_W-1:0] SETTLE_START = SETTLE_W'(QSC_SETTLE_CYCLES);
  localparam logic [QSC_STEP_W-1:0] STEP_DRAIN_ALL = QSC_STEP_W'(QSC_NO_FAB_SNP);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  // APB access
  rw_apb_e                             apb_r;
  rw_apb_e                             apb_nxt;
  rw_csr_sel_e                         acc_sel_r;
  rw_csr_sel_e                         acc_sel_nxt;
  logic                                acc_write_r;
  logic                                acc_write_nxt;
  logic                                acc_err_r;
  logic                                acc_err_nxt;
  rw_pdata_t                           prdata_r;
  rw_pdata_t                           prdata_nxt;
  rw_csr_sel_e                         dec_sel;
  logic                                dec_err;
  rw_pdata_t                           read_data;
  logic                                done;
  logic                                win_err;
  logic                                wr;
  logic                                rd;

  // Control
  logic                                ctrl_en_r;
  logic                                ctrl_en_nxt;
  logic                                ctrl_tbl_vld_r;
  logic                                ctrl_tbl_vld_nxt;
  logic                                peer_absent_r;
  logic                                peer_absent_nxt;
  rw_node_t                            node_id_r;
  rw_node_t                            node_id_nxt;
  logic        [       QSC_STEP_W-1:0] qsc_step_r;
  logic        [       QSC_STEP_W-1:0] qsc_step_nxt;
  logic        [         SETTLE_W-1:0] settle_r;
  logic        [         SETTLE_W-1:0] settle_nxt;
  logic        [TO_EPOCH_CYCLES_W-1:0] to_epoch_r;
  logic        [TO_EPOCH_CYCLES_W-1:0] to_epoch_nxt;
  logic        [    TO_LIMIT_TO_W-1:0] to_limit_r;
  logic        [    TO_LIMIT_TO_W-1:0] to_limit_nxt;
  logic        [   TO_LIMIT_ESC_W-1:0] esc_limit_r;
  logic        [   TO_LIMIT_ESC_W-1:0] esc_limit_nxt;

  // Status
  logic                                otrk_idle_r;
  logic                                itrk_req_idle_r;
  logic                                all_idle_r;
  logic                                sf_init_busy_r;
  logic                                lnk_up_r;
  logic        [SLOT_USED_COUNT_W-1:0] slot_used_r;
  logic                                idle_valid;
  logic                                tbl_win;

  // Peer loss
  logic                                lnk_seen_r;
  logic                                lnk_seen_nxt;
  logic                                peer_lost_r;
  logic                                peer_lost_set;

  // Table window and load check
  logic                                tbl_wr;
  logic        [            TBL_W-1:0] tbl_word;
  logic                                tbl_refuse;
  logic                                refused_clr;
  logic                                refused_r;
  logic                                refused_nxt;
  rw_tidx_t                            refused_idx_r;
  rw_tidx_t                            refused_idx_nxt;
  rw_tidx_t                            tbl_addr_r;
  rw_tidx_t                            tbl_addr_nxt;
  logic        [         TBL_HALF-1:0] tbl_lo_r;
  logic        [         TBL_HALF-1:0] tbl_lo_nxt;
  logic        [         TBL_HALF-1:0] tbl_hi_r;
  logic        [         TBL_HALF-1:0] tbl_hi_nxt;

  // Error log
  logic        [            N_ERR-1:0] err_new;
  logic        [            N_ERR-1:0] err_stat_r;
  logic        [            N_ERR-1:0] err_stat_nxt;
  logic        [            N_ERR-1:0] err_clr;
  logic        [            N_ERR-1:0] irq_en_r;
  logic        [            N_ERR-1:0] irq_en_nxt;
  logic                                log_clr;
  logic                                log_open;
  logic                                log_take;
  logic                                log_vld_r;
  logic                                log_vld_nxt;
  logic        [  ERR_INFO_TYPE_W-1:0] log_type_r;
  logic        [  ERR_INFO_TYPE_W-1:0] log_type_nxt;
  logic        [  ERR_INFO_CODE_W-1:0] log_code_r;
  logic        [  ERR_INFO_CODE_W-1:0] log_code_nxt;
  rw_tidx_t                            log_tidx_r;
  rw_tidx_t                            log_tidx_nxt;
  logic        [   ERR_INFO_TRK_W-1:0] log_trk_r;
  logic        [   ERR_INFO_TRK_W-1:0] log_trk_nxt;
  rw_addr_t                            log_addr_r;
  rw_addr_t                            log_addr_nxt;
  logic        [                  2:0] err_extra;
  logic        [  ERR_CNT_COUNT_W-1:0] err_cnt_base;
  logic        [    ERR_CNT_COUNT_W:0] err_cnt_sum;
  logic        [  ERR_CNT_COUNT_W-1:0] err_cnt_r;
  logic        [  ERR_CNT_COUNT_W-1:0] err_cnt_nxt;

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------

  assign dec_sel = csr_decode(i_paddr);
  assign dec_err = (dec_sel == SEL_NONE) || (i_pwrite && !csr_writable(dec_sel));

  // The table read enable compares the address with the TBL_DATA_LO offset
  // beside the full decode, because its port share leaves only a few gates
  // from i_paddr to the table RAM. A read of an offset in the map never takes
  // PSLVERR, so the compare gives the same enable as the decode.
  assign o_tbl_re = (apb_r == APB_SETUP) && i_psel && !i_pwrite && (i_paddr == REG_TBL_DATA_LO);

  // PREADY is gated by reset so that it is low from the first reset cycle
  assign o_pready = i_rst_n && (apb_r == APB_DONE);
  assign done = o_pready && i_psel && i_penable;
  assign win_err = acc_write_r && (acc_sel_r == SEL_TBL_DATA_HI) && !tbl_win;
  assign o_pslverr = o_pready && (acc_err_r || win_err);
  assign o_prdata = prdata_r;
  assign wr = done && acc_write_r && !acc_err_r && !win_err;
  assign rd = done && !acc_write_r && !acc_err_r;

  // Decode in the setup cycle. An access already in its access phase when
  // reset ends is decoded in its first cycle and answered one cycle later.
  always_comb begin
    apb_nxt       = apb_r;
    acc_sel_nxt   = acc_sel_r;
    acc_write_nxt = acc_write_r;
    acc_err_nxt   = acc_err_r;
    prdata_nxt    = prdata_r;
    tbl_hi_nxt    = tbl_hi_r;

    unique case (apb_r)
      APB_SETUP: begin
        if (i_psel) begin
          acc_sel_nxt   = dec_sel;
          acc_write_nxt = i_pwrite;
          acc_err_nxt   = dec_err;
          prdata_nxt    = (dec_err || i_pwrite) ? '0 : read_data;
          if (o_tbl_re) begin
            apb_nxt = APB_TBL;
          end else begin
            apb_nxt = APB_DONE;
          end
        end
      end

      APB_TBL: begin
        prdata_nxt = i_tbl_rdata[TBL_HALF-1:0];
        tbl_hi_nxt = i_tbl_rdata[TBL_W-1:TBL_HALF];
        apb_nxt    = APB_DONE;
      end

      APB_DONE: begin
        if (done || !i_psel) begin
          apb_nxt = APB_SETUP;
        end
      end

      default: begin
        apb_nxt = APB_SETUP;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_r       <= APB_SETUP;
      acc_sel_r   <= SEL_NONE;
      acc_write_r <= 1'b0;
      acc_err_r   <= 1'b0;
      prdata_r    <= '0;
    end else begin
      apb_r       <= apb_nxt;
      acc_sel_r   <= acc_sel_nxt;
      acc_write_r <= acc_write_nxt;
      acc_err_r   <= acc_err_nxt;
      prdata_r    <= prdata_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  always_comb begin
    read_data = '0;

    unique case (dec_sel)
      SEL_ID: begin
        read_data = ID_VALUE;
      end

      SEL_VERSION: begin
        read_data = VERSION_VALUE;
      end

      SEL_CTRL: begin
        read_data[CTRL_EN_LSB]                      = ctrl_en_r;
        read_data[CTRL_TBL_VLD_LSB]                 = ctrl_tbl_vld_r;
        read_data[CTRL_PEER_ABSENT_LSB]             = peer_absent_r;
        read_data[CTRL_NODE_ID_LSB+:CTRL_NODE_ID_W] = node_id_r;
      end

      SEL_QSC: begin
        read_data[QSC_STEP_LSB+:QSC_STEP_W] = qsc_step_r;
      end

      SEL_STATUS: begin
        read_data[STATUS_OTRK_IDLE_LSB]     = otrk_idle_r && idle_valid;
        read_data[STATUS_ITRK_REQ_IDLE_LSB] = itrk_req_idle_r && idle_valid;
        read_data[STATUS_ALL_IDLE_LSB]      = all_idle_r && idle_valid;
        read_data[STATUS_SF_INIT_BUSY_LSB]  = sf_init_busy_r;
        read_data[STATUS_LNK_UP_LSB]        = lnk_up_r;
        read_data[STATUS_PEER_LOST_LSB]     = peer_lost_r;
        read_data[STATUS_EN_LSB]            = o_en;
        read_data[STATUS_TBL_WIN_LSB]       = tbl_win;
      end

      SEL_SLOT_USED: begin
        read_data[SLOT_USED_COUNT_LSB+:SLOT_USED_COUNT_W] = slot_used_r;
      end

      SEL_TO_EPOCH: begin
        read_data[TO_EPOCH_CYCLES_LSB+:TO_EPOCH_CYCLES_W] = to_epoch_r;
      end

      SEL_TO_LIMIT: begin
        read_data[TO_LIMIT_TO_LSB+:TO_LIMIT_TO_W]   = to_limit_r;
        read_data[TO_LIMIT_ESC_LSB+:TO_LIMIT_ESC_W] = esc_limit_r;
      end

      SEL_TBL_ADDR: begin
        read_data[TBL_ADDR_INDEX_LSB+:TBL_ADDR_INDEX_W] = tbl_addr_r;
      end

      SEL_TBL_DATA_HI: begin
        read_data[TBL_DATA_HI_DATA_LSB+:TBL_DATA_HI_DATA_W] = tbl_hi_r;
      end

      SEL_TBL_STAT: begin
        read_data[TBL_STAT_REFUSED_LSB]                 = refused_r;
        read_data[TBL_STAT_INDEX_LSB+:TBL_STAT_INDEX_W] = refused_idx_r;
      end

      SEL_ERR_STAT: begin
        read_data[ERR_STAT_PROTO_LSB]     = err_stat_r[0];
        read_data[ERR_STAT_TIMEOUT_LSB]   = err_stat_r[1];
        read_data[ERR_STAT_PEER_LOST_LSB] = err_stat_r[2];
        read_data[ERR_STAT_TBL_LSB]       = err_stat_r[3];
        read_data[ERR_STAT_LOG_VLD_LSB]   = log_vld_r;
      end

      SEL_ERR_IRQ_EN: begin
        read_data[ERR_IRQ_EN_PROTO_LSB]     = irq_en_r[0];
        read_data[ERR_IRQ_EN_TIMEOUT_LSB]   = irq_en_r[1];
        read_data[ERR_IRQ_EN_PEER_LOST_LSB] = irq_en_r[2];
        read_data[ERR_IRQ_EN_TBL_LSB]       = irq_en_r[3];
      end

      SEL_ERR_INFO: begin
        read_data[ERR_INFO_TYPE_LSB+:ERR_INFO_TYPE_W] = log_type_r;
        read_data[ERR_INFO_CODE_LSB+:ERR_INFO_CODE_W] = log_code_r;
        read_data[ERR_INFO_TIDX_LSB+:ERR_INFO_TIDX_W] = log_tidx_r;
        read_data[ERR_INFO_TRK_LSB+:ERR_INFO_TRK_W]   = log_trk_r;
      end

      SEL_ERR_ADDR_LO: begin
        read_data[ERR_ADDR_LO_ADDR_LSB+:ERR_ADDR_LO_ADDR_W] = log_addr_r[ERR_ADDR_LO_ADDR_W-1:0];
      end

      SEL_ERR_ADDR_HI: begin
        read_data[ERR_ADDR_HI_ADDR_LSB+:ERR_ADDR_HI_ADDR_W] =
            log_addr_r[ADDR_W-1:ERR_ADDR_LO_ADDR_W];
      end

      SEL_ERR_CNT: begin
        read_data[ERR_CNT_COUNT_LSB+:ERR_CNT_COUNT_W] = err_cnt_r;
      end

      default: begin
        read_data = '0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------

  always_comb begin
    ctrl_en_nxt      = ctrl_en_r;
    ctrl_tbl_vld_nxt = ctrl_tbl_vld_r;
    peer_absent_nxt  = peer_absent_r;
    node_id_nxt      = node_id_r;
    qsc_step_nxt     = qsc_step_r;
    to_epoch_nxt     = to_epoch_r;
    to_limit_nxt     = to_limit_r;
    esc_limit_nxt    = esc_limit_r;
    irq_en_nxt       = irq_en_r;
    settle_nxt       = (settle_r != '0) ? settle_r - 1'b1 : settle_r;

    if (wr) begin
      unique case (acc_sel_r)
        SEL_CTRL: begin
          ctrl_en_nxt      = i_pwdata[CTRL_EN_LSB];
          ctrl_tbl_vld_nxt = i_pwdata[CTRL_TBL_VLD_LSB];
          peer_absent_nxt  = i_pwdata[CTRL_PEER_ABSENT_LSB];
          node_id_nxt      = i_pwdata[CTRL_NODE_ID_LSB+:CTRL_NODE_ID_W];
        end

        SEL_QSC: begin
          qsc_step_nxt = i_pwdata[QSC_STEP_LSB+:QSC_STEP_W];
          settle_nxt   = SETTLE_START;
        end

        SEL_TO_EPOCH: begin
          to_epoch_nxt = i_pwdata[TO_EPOCH_CYCLES_LSB+:TO_EPOCH_CYCLES_W];
        end

        SEL_TO_LIMIT: begin
          to_limit_nxt  = i_pwdata[TO_LIMIT_TO_LSB+:TO_LIMIT_TO_W];
          esc_limit_nxt = i_pwdata[TO_LIMIT_ESC_LSB+:TO_LIMIT_ESC_W];
        end

        SEL_ERR_IRQ_EN: begin
          irq_en_nxt[0] = i_pwdata[ERR_IRQ_EN_PROTO_LSB];
          irq_en_nxt[1] = i_pwdata[ERR_IRQ_EN_TIMEOUT_LSB];
          irq_en_nxt[2] = i_pwdata[ERR_IRQ_EN_PEER_LOST_LSB];
          irq_en_nxt[3] = i_pwdata[ERR_IRQ_EN_TBL_LSB];
        end

        default: begin
        end
      endcase
    end

    // The link clears the window at its first edge, and a write of one
    // after that edge is dropped
    if (lnk_seen_nxt) begin
      peer_absent_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_en_r      <= CTRL_RST[CTRL_EN_LSB];
      ctrl_tbl_vld_r <= CTRL_RST[CTRL_TBL_VLD_LSB];
      peer_absent_r  <= CTRL_RST[CTRL_PEER_ABSENT_LSB];
      node_id_r      <= CTRL_RST[CTRL_NODE_ID_LSB+:CTRL_NODE_ID_W];
      qsc_step_r     <= QSC_RST[QSC_STEP_LSB+:QSC_STEP_W];
      settle_r       <= '0;
      to_epoch_r     <= TO_EPOCH_RST[TO_EPOCH_CYCLES_LSB+:TO_EPOCH_CYCLES_W];
      to_limit_r     <= TO_LIMIT_RST[TO_LIMIT_TO_LSB+:TO_LIMIT_TO_W];
      esc_limit_r    <= TO_LIMIT_RST[TO_LIMIT_ESC_LSB+:TO_LIMIT_ESC_W];
      irq_en_r       <= '0;
    end else begin
      ctrl_en_r      <= ctrl_en_nxt;
      ctrl_tbl_vld_r <= ctrl_tbl_vld_nxt;
      peer_absent_r  <= peer_absent_nxt;
      node_id_r      <= node_id_nxt;
      qsc_step_r     <= qsc_step_nxt;
      settle_r       <= settle_nxt;
      to_epoch_r     <= to_epoch_nxt;
      to_limit_r     <= to_limit_nxt;
      esc_limit_r    <= esc_limit_nxt;
      irq_en_r       <= irq_en_nxt;
    end
  end

  // A refused row stops the engine until software clears TBL_STAT, because
  // the table then holds a load that was not completed as written
  assign o_en          = ctrl_en_r && ctrl_tbl_vld_r && !refused_r;
  assign o_peer_absent = peer_absent_r;
  assign o_node_id     = node_id_r;
  assign o_qsc_step    = qsc_step_r;
  assign o_to_epoch    = to_epoch_r;
  assign o_to_limit    = to_limit_r;
  assign o_esc_limit   = esc_limit_r;

  // ---------------------------------------------------------------------------
  // Status and quiesce
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      otrk_idle_r     <= 1'b0;
      itrk_req_idle_r <= 1'b0;
      all_idle_r      <= 1'b0;
      sf_init_busy_r  <= 1'b0;
      lnk_up_r        <= 1'b0;
      slot_used_r     <= '0;
    end else begin
      otrk_idle_r     <= i_otrk_idle;
      itrk_req_idle_r <= i_itrk_req_idle;
      all_idle_r      <= i_otrk_idle && i_itrk_idle && !i_busy;
      sf_init_busy_r  <= i_sf_init_busy;
      lnk_up_r        <= i_lnk_up;
      slot_used_r     <= SLOT_USED_COUNT_W'(i_slot_used);
    end
  end

  // Idle is hidden for a few cycles after a step change, because a request
  // selected just before the change takes its tracker after idle was sampled.
  assign idle_valid = (settle_r == '0);
  assign tbl_win    = !o_en || ((qsc_step_r == STEP_DRAIN_ALL) && all_idle_r && idle_valid);

  // ---------------------------------------------------------------------------
  // Peer loss
  // ---------------------------------------------------------------------------

  // Link seen from the edge at which i_lnk_up is first high. Peer loss
  // still waits for lnk_up_r to fall, so its timing is that of the status bit.
  assign lnk_seen_nxt  = lnk_seen_r || i_lnk_up;
  assign peer_lost_set = lnk_seen_r && !lnk_up_r && !peer_lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lnk_seen_r  <= 1'b0;
      peer_lost_r <= 1'b0;
    end else begin
      lnk_seen_r  <= lnk_seen_nxt;
      peer_lost_r <= peer_lost_r || peer_lost_set;
    end
  end

  assign o_peer_lost = peer_lost_r;

  // ---------------------------------------------------------------------------
  // Table window
  // ---------------------------------------------------------------------------

  always_comb begin
    tbl_addr_nxt = tbl_addr_r;
    tbl_lo_nxt   = tbl_lo_r;

    if (wr && (acc_sel_r == SEL_TBL_ADDR)) begin
      tbl_addr_nxt = i_pwdata[TBL_ADDR_INDEX_LSB+:TBL_ADDR_INDEX_W];
    end

    if (wr && (acc_sel_r == SEL_TBL_DATA_LO)) begin
      tbl_lo_nxt = i_pwdata[TBL_DATA_LO_DATA_LSB+:TBL_DATA_LO_DATA_W];
    end

    if ((wr || rd) && (acc_sel_r == SEL_TBL_DATA_HI)) begin
      tbl_addr_nxt = tbl_addr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_addr_r <= TBL_ADDR_RST[TBL_ADDR_INDEX_LSB+:TBL_ADDR_INDEX_W];
      tbl_lo_r   <= TBL_DATA_LO_RST;
      tbl_hi_r   <= TBL_DATA_HI_RST;
    end else begin
      tbl_addr_r <= tbl_addr_nxt;
      tbl_lo_r   <= tbl_lo_nxt;
      tbl_hi_r   <= tbl_hi_nxt;
    end
  end

  // A refused row is not written, and the index still advances, so that
  // the rest of a load lands at its own indices
  assign tbl_wr      = wr && (acc_sel_r == SEL_TBL_DATA_HI);
  assign tbl_word    = {i_pwdata, tbl_lo_r};
  assign tbl_refuse  = tbl_wr && row_refused(tbl_word);
  assign o_tbl_we    = tbl_wr && !tbl_refuse;
  assign o_tbl_waddr = tbl_addr_r;
  assign o_tbl_wdata = tbl_word;
  assign o_tbl_raddr = tbl_addr_r;

  // ---------------------------------------------------------------------------
  // Load check
  // ---------------------------------------------------------------------------

  assign refused_clr = wr && (acc_sel_r == SEL_TBL_STAT) && i_pwdata[TBL_STAT_REFUSED_LSB];

  always_comb begin
    refused_nxt     = refused_r;
    refused_idx_nxt = refused_idx_r;

    if (refused_clr) begin
      refused_nxt     = 1'b0;
      refused_idx_nxt = '0;
    end

    if (tbl_refuse && !refused_r) begin
      refused_nxt     = 1'b1;
      refused_idx_nxt = tbl_addr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r     <= TBL_STAT_RST[TBL_STAT_REFUSED_LSB];
      refused_idx_r <= TBL_STAT_RST[TBL_STAT_INDEX_LSB+:TBL_STAT_INDEX_W];
    end else begin
      refused_r     <= refused_nxt;
      refused_idx_r <= refused_idx_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Error status
  // ---------------------------------------------------------------------------

  assign err_new = {tbl_refuse, peer_lost_set, i_to_vld, i_err_vld};
  assign log_clr = wr && (acc_sel_r == SEL_ERR_STAT) && i_pwdata[ERR_STAT_LOG_VLD_LSB];

  always_comb begin
    err_clr = '0;
    if (wr && (acc_sel_r == SEL_ERR_STAT)) begin
      err_clr[0] = i_pwdata[ERR_STAT_PROTO_LSB];
      err_clr[1] = i_pwdata[ERR_STAT_TIMEOUT_LSB];
      err_clr[2] = i_pwdata[ERR_STAT_PEER_LOST_LSB];
      err_clr[3] = i_pwdata[ERR_STAT_TBL_LSB];
    end
  end

  // A new error wins over a clear in the same cycle
  assign err_stat_nxt = (err_stat_r & ~err_clr) | err_new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_stat_r <= '0;
    end else begin
      err_stat_r <= err_stat_nxt;
    end
  end

  assign o_irq = |(err_stat_r & irq_en_r);

  // ---------------------------------------------------------------------------
  // First error and count
  // ---------------------------------------------------------------------------

  assign log_open = !log_vld_r || log_clr;
  assign log_take = log_open && (|err_new);

  always_comb begin
    log_vld_nxt  = log_take || (log_vld_r && !log_clr);
    log_type_nxt = log_type_r;
    log_code_nxt = log_code_r;
    log_tidx_nxt = log_tidx_r;
    log_trk_nxt  = log_trk_r;
    log_addr_nxt = log_addr_r;

    if (log_clr) begin
      log_type_nxt = '0;
      log_code_nxt = '0;
      log_tidx_nxt = '0;
      log_trk_nxt  = '0;
      log_addr_nxt = '0;
    end

    if (log_take) begin
      if (i_err_vld) begin
        log_type_nxt = ERR_INFO_TYPE_W'(ERR_TYPE_PROTO);
        log_code_nxt = i_err_code;
        log_tidx_nxt = i_err_tidx;
        log_trk_nxt  = ERR_INFO_TRK_W'(i_err_trk);
        log_addr_nxt = i_err_addr;
      end else if (i_to_vld) begin
        log_type_nxt = ERR_INFO_TYPE_W'(ERR_TYPE_TIMEOUT);
        log_code_nxt = '0;
        log_tidx_nxt = '0;
        log_trk_nxt  = ERR_INFO_TRK_W'(i_to_trk);
        log_addr_nxt = '0;
      end else if (peer_lost_set) begin
        log_type_nxt = ERR_INFO_TYPE_W'(ERR_TYPE_PEER_LOST);
        log_code_nxt = '0;
        log_tidx_nxt = '0;
        log_trk_nxt  = '0;
        log_addr_nxt = '0;
      end else begin
        log_type_nxt = ERR_INFO_TYPE_W'(ERR_TYPE_TBL);
        log_code_nxt = '0;
        log_tidx_nxt = tbl_addr_r;
        log_trk_nxt  = '0;
        log_addr_nxt = '0;
      end
    end
  end

  // Errors not captured this cycle, at most four
  always_comb begin
    err_extra = 3'(err_new[0]) + 3'(err_new[1]) + 3'(err_new[2]) + 3'(err_new[3]) - 3'(log_take);
  end

  assign err_cnt_base = log_clr ? '0 : err_cnt_r;
  assign err_cnt_sum  = {1'b0, err_cnt_base} + (ERR_CNT_COUNT_W + 1)'(err_extra);
  assign err_cnt_nxt  = err_cnt_sum[ERR_CNT_COUNT_W] ? '1 : err_cnt_sum[ERR_CNT_COUNT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_vld_r  <= 1'b0;
      log_type_r <= '0;
      log_code_r <= '0;
      log_tidx_r <= '0;
      log_trk_r  <= '0;
      log_addr_r <= '0;
      err_cnt_r  <= '0;
    end else begin
      log_vld_r  <= log_vld_nxt;
      log_type_r <= log_type_nxt;
      log_code_r <= log_code_nxt;
      log_tidx_r <= log_tidx_nxt;
      log_trk_r  <= log_trk_nxt;
      log_addr_r <= log_addr_nxt;
      err_cnt_r  <= err_cnt_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // APB protocol
  a_enable_with_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);

  a_setup_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable |=> i_psel && i_penable);

  a_access_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && i_penable && !o_pready |=> i_psel && i_penable);

  // An access that has not completed keeps its address and data
  logic access_open;
  logic wdata_open;
  assign access_open = i_psel && !done;
  assign wdata_open  = access_open && i_pwrite;

  a_addr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_open |=> $stable(i_paddr));

  a_write_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_open |=> $stable(i_pwrite));

  a_wdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wdata_open |=> $stable(i_pwdata));

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  // Table window
  a_tbl_write_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbl_we |-> tbl_win);

  // Nothing is admitted at step 3, so an idle engine stays idle until QSC or
  // CTRL is written and a load never meets a running transition
  a_step3_stays_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_en && (qsc_step_r == STEP_DRAIN_ALL) && all_idle_r && idle_valid &&
      !(wr && (acc_sel_r inside {SEL_QSC, SEL_CTRL})) |=> all_idle_r);

  a_refused_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbl_we |-> !row_refused(o_tbl_wdata));

  a_refused_stops_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refused_r |-> !o_en);

  a_tbl_read_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbl_re |=> apb_r == APB_TBL);

  a_tbl_read_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tbl_re == ((apb_r == APB_SETUP) && i_psel && !i_pwrite && !dec_err &&
                   (dec_sel == SEL_TBL_DATA_LO)));

  // Peer absent window
  a_peer_absent_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lnk_up |=> !o_peer_absent);

  a_peer_absent_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lnk_seen_r |-> !o_peer_absent);

  // Peer loss and error log
  a_peer_lost_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_peer_lost |=> o_peer_lost);

  a_log_type_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_vld_r == (log_type_r != '0));

  a_err_cnt_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_cnt_r == '1 && !log_clr |=> err_cnt_r == '1);
`endif

endmodule
