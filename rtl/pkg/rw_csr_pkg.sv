// =============================================================================
// rw_csr_pkg.sv
// Register offsets, fields and reset values
// =============================================================================

package rw_csr_pkg;

  import rw_cfg_pkg::*;

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------

  localparam int PADDR_W = 12;
  localparam int PDATA_W = 32;

  typedef logic [PADDR_W-1:0] rw_paddr_t;
  typedef logic [PDATA_W-1:0] rw_pdata_t;

  // ---------------------------------------------------------------------------
  // Offsets
  // ---------------------------------------------------------------------------

  // verilog_format: off
  localparam rw_paddr_t REG_ID          = 12'h000;
  localparam rw_paddr_t REG_VERSION     = 12'h004;
  localparam rw_paddr_t REG_CTRL        = 12'h008;
  localparam rw_paddr_t REG_QSC         = 12'h00C;
  localparam rw_paddr_t REG_STATUS      = 12'h010;
  localparam rw_paddr_t REG_SLOT_USED   = 12'h014;
  localparam rw_paddr_t REG_TO_EPOCH    = 12'h020;
  localparam rw_paddr_t REG_TO_LIMIT    = 12'h024;
  localparam rw_paddr_t REG_TBL_ADDR    = 12'h040;
  localparam rw_paddr_t REG_TBL_DATA_LO = 12'h044;
  localparam rw_paddr_t REG_TBL_DATA_HI = 12'h048;
  localparam rw_paddr_t REG_TBL_STAT    = 12'h04C;
  localparam rw_paddr_t REG_ERR_STAT    = 12'h060;
  localparam rw_paddr_t REG_ERR_IRQ_EN  = 12'h064;
  localparam rw_paddr_t REG_ERR_INFO    = 12'h068;
  localparam rw_paddr_t REG_ERR_ADDR_LO = 12'h06C;
  localparam rw_paddr_t REG_ERR_ADDR_HI = 12'h070;
  localparam rw_paddr_t REG_ERR_CNT     = 12'h074;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Fields, as least significant bit and width
  // ---------------------------------------------------------------------------

  // verilog_format: off
  // VERSION
  localparam int VERSION_MINOR_LSB        = 0;
  localparam int VERSION_MINOR_W          = 8;
  localparam int VERSION_MAJOR_LSB        = 8;
  localparam int VERSION_MAJOR_W          = 8;
  localparam int VERSION_REDUCED_LSB      = 16;
  localparam int VERSION_REDUCED_W        = 1;

  // CTRL
  localparam int CTRL_EN_LSB              = 0;
  localparam int CTRL_EN_W                = 1;
  localparam int CTRL_TBL_VLD_LSB         = 1;
  localparam int CTRL_TBL_VLD_W           = 1;
  localparam int CTRL_PEER_ABSENT_LSB     = 2;
  localparam int CTRL_PEER_ABSENT_W       = 1;
  localparam int CTRL_NODE_ID_LSB         = 8;
  localparam int CTRL_NODE_ID_W           = 6;

  // QSC
  localparam int QSC_STEP_LSB             = 0;
  localparam int QSC_STEP_W               = 2;

  // STATUS
  localparam int STATUS_OTRK_IDLE_LSB     = 0;
  localparam int STATUS_OTRK_IDLE_W       = 1;
  localparam int STATUS_ITRK_REQ_IDLE_LSB = 1;
  localparam int STATUS_ITRK_REQ_IDLE_W   = 1;
  localparam int STATUS_ALL_IDLE_LSB      = 2;
  localparam int STATUS_ALL_IDLE_W        = 1;
  localparam int STATUS_SF_INIT_BUSY_LSB  = 3;
  localparam int STATUS_SF_INIT_BUSY_W    = 1;
  localparam int STATUS_LNK_UP_LSB        = 4;
  localparam int STATUS_LNK_UP_W          = 1;
  localparam int STATUS_PEER_LOST_LSB     = 5;
  localparam int STATUS_PEER_LOST_W       = 1;
  localparam int STATUS_EN_LSB            = 6;
  localparam int STATUS_EN_W              = 1;
  localparam int STATUS_TBL_WIN_LSB       = 7;
  localparam int STATUS_TBL_WIN_W         = 1;

  // SLOT_USED
  localparam int SLOT_USED_COUNT_LSB      = 0;
  localparam int SLOT_USED_COUNT_W        = 9;

  // TO_EPOCH
  localparam int TO_EPOCH_CYCLES_LSB      = 0;
  localparam int TO_EPOCH_CYCLES_W        = 16;

  // TO_LIMIT
  localparam int TO_LIMIT_TO_LSB          = 0;
  localparam int TO_LIMIT_TO_W            = 4;
  localparam int TO_LIMIT_ESC_LSB         = 8;
  localparam int TO_LIMIT_ESC_W           = 4;

  // TBL_ADDR
  localparam int TBL_ADDR_INDEX_LSB       = 0;
  localparam int TBL_ADDR_INDEX_W         = 10;

  // TBL_DATA_LO, TBL_DATA_HI
  localparam int TBL_DATA_LO_DATA_LSB     = 0;
  localparam int TBL_DATA_LO_DATA_W       = 32;
  localparam int TBL_DATA_HI_DATA_LSB     = 0;
  localparam int TBL_DATA_HI_DATA_W       = 32;

  // TBL_STAT
  localparam int TBL_STAT_REFUSED_LSB     = 0;
  localparam int TBL_STAT_REFUSED_W       = 1;
  localparam int TBL_STAT_INDEX_LSB       = 16;
  localparam int TBL_STAT_INDEX_W         = 10;

  // ERR_STAT and ERR_IRQ_EN share the four interrupt bit positions
  localparam int ERR_STAT_PROTO_LSB       = 0;
  localparam int ERR_STAT_PROTO_W         = 1;
  localparam int ERR_STAT_TIMEOUT_LSB     = 1;
  localparam int ERR_STAT_TIMEOUT_W       = 1;
  localparam int ERR_STAT_PEER_LOST_LSB   = 2;
  localparam int ERR_STAT_PEER_LOST_W     = 1;
  localparam int ERR_STAT_TBL_LSB         = 3;
  localparam int ERR_STAT_TBL_W           = 1;
  localparam int ERR_STAT_LOG_VLD_LSB     = 8;
  localparam int ERR_STAT_LOG_VLD_W       = 1;

  localparam int ERR_IRQ_EN_PROTO_LSB     = 0;
  localparam int ERR_IRQ_EN_PROTO_W       = 1;
  localparam int ERR_IRQ_EN_TIMEOUT_LSB   = 1;
  localparam int ERR_IRQ_EN_TIMEOUT_W     = 1;
  localparam int ERR_IRQ_EN_PEER_LOST_LSB = 2;
  localparam int ERR_IRQ_EN_PEER_LOST_W   = 1;
  localparam int ERR_IRQ_EN_TBL_LSB       = 3;
  localparam int ERR_IRQ_EN_TBL_W         = 1;

  // ERR_INFO
  localparam int ERR_INFO_TYPE_LSB        = 0;
  localparam int ERR_INFO_TYPE_W          = 3;
  localparam int ERR_INFO_CODE_LSB        = 4;
  localparam int ERR_INFO_CODE_W          = 4;
  localparam int ERR_INFO_TIDX_LSB        = 8;
  localparam int ERR_INFO_TIDX_W          = 10;
  localparam int ERR_INFO_TRK_LSB         = 20;
  localparam int ERR_INFO_TRK_W           = 9;

  // ERR_ADDR_LO, ERR_ADDR_HI hold line address bits 31:0 and 39:32
  localparam int ERR_ADDR_LO_ADDR_LSB     = 0;
  localparam int ERR_ADDR_LO_ADDR_W       = 32;
  localparam int ERR_ADDR_HI_ADDR_LSB     = 0;
  localparam int ERR_ADDR_HI_ADDR_W       = 8;

  // ERR_CNT
  localparam int ERR_CNT_COUNT_LSB        = 0;
  localparam int ERR_CNT_COUNT_W          = 16;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Values
  // ---------------------------------------------------------------------------

  // verilog_format: off
  // ASCII "RCCB"
  localparam rw_pdata_t ID_VALUE          = 32'h5243_4342;
  localparam int        VERSION_MAJOR     = 1;
  localparam int        VERSION_MINOR     = 0;

  // Error log types
  localparam int ERR_TYPE_NONE            = 0;
  localparam int ERR_TYPE_PROTO           = 1;
  localparam int ERR_TYPE_TIMEOUT         = 2;
  localparam int ERR_TYPE_PEER_LOST       = 3;
  localparam int ERR_TYPE_TBL             = 4;

  // Quiesce steps
  localparam int QSC_RUN                  = 0;
  localparam int QSC_NO_FAB_REQ           = 1;
  localparam int QSC_NO_REQ               = 2;
  localparam int QSC_NO_FAB_SNP           = 3;

  // Idle bits read as zero this long after a QSC write, so that a request
  // already selected by the engine is seen before software reads idle
  localparam int QSC_SETTLE_CYCLES        = 8;

  // Reset values of the writable registers
  localparam rw_pdata_t CTRL_RST          = 32'h0000_0000;
  localparam rw_pdata_t QSC_RST           = 32'h0000_0000;
  localparam rw_pdata_t TO_EPOCH_RST      = 32'h0000_1000;
  localparam rw_pdata_t TO_LIMIT_RST      = 32'h0000_020F;
  localparam rw_pdata_t TBL_ADDR_RST      = 32'h0000_0000;
  localparam rw_pdata_t TBL_DATA_LO_RST   = 32'h0000_0000;
  localparam rw_pdata_t TBL_DATA_HI_RST   = 32'h0000_0000;
  localparam rw_pdata_t TBL_STAT_RST      = 32'h0000_0000;
  localparam rw_pdata_t ERR_STAT_RST      = 32'h0000_0000;
  localparam rw_pdata_t ERR_IRQ_EN_RST    = 32'h0000_0000;
  // verilog_format: on

  // Version word as read
  localparam rw_pdata_t VERSION_VALUE = rw_pdata_t'(
      (VERSION_MINOR << VERSION_MINOR_LSB) |
      (VERSION_MAJOR << VERSION_MAJOR_LSB) |
      (int'(REDUCED) << VERSION_REDUCED_LSB));

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------

  typedef enum logic [4:0] {
    SEL_NONE        = 5'd0,
    SEL_ID          = 5'd1,
    SEL_VERSION     = 5'd2,
    SEL_CTRL        = 5'd3,
    SEL_QSC         = 5'd4,
    SEL_STATUS      = 5'd5,
    SEL_SLOT_USED   = 5'd6,
    SEL_TO_EPOCH    = 5'd7,
    SEL_TO_LIMIT    = 5'd8,
    SEL_TBL_ADDR    = 5'd9,
    SEL_TBL_DATA_LO = 5'd10,
    SEL_TBL_DATA_HI = 5'd11,
    SEL_ERR_STAT    = 5'd12,
    SEL_ERR_IRQ_EN  = 5'd13,
    SEL_ERR_INFO    = 5'd14,
    SEL_ERR_ADDR_LO = 5'd15,
    SEL_ERR_ADDR_HI = 5'd16,
    SEL_ERR_CNT     = 5'd17,
    SEL_TBL_STAT    = 5'd18
  } rw_csr_sel_e;

  // APB slave phases
  typedef enum logic [1:0] {
    APB_SETUP = 2'd0,
    APB_TBL   = 2'd1,
    APB_DONE  = 2'd2
  } rw_apb_e;

  function automatic rw_csr_sel_e csr_decode(rw_paddr_t addr);
    case (addr)
      REG_ID:          csr_decode = SEL_ID;
      REG_VERSION:     csr_decode = SEL_VERSION;
      REG_CTRL:        csr_decode = SEL_CTRL;
      REG_QSC:         csr_decode = SEL_QSC;
      REG_STATUS:      csr_decode = SEL_STATUS;
      REG_SLOT_USED:   csr_decode = SEL_SLOT_USED;
      REG_TO_EPOCH:    csr_decode = SEL_TO_EPOCH;
      REG_TO_LIMIT:    csr_decode = SEL_TO_LIMIT;
      REG_TBL_ADDR:    csr_decode = SEL_TBL_ADDR;
      REG_TBL_DATA_LO: csr_decode = SEL_TBL_DATA_LO;
      REG_TBL_DATA_HI: csr_decode = SEL_TBL_DATA_HI;
      REG_TBL_STAT:    csr_decode = SEL_TBL_STAT;
      REG_ERR_STAT:    csr_decode = SEL_ERR_STAT;
      REG_ERR_IRQ_EN:  csr_decode = SEL_ERR_IRQ_EN;
      REG_ERR_INFO:    csr_decode = SEL_ERR_INFO;
      REG_ERR_ADDR_LO: csr_decode = SEL_ERR_ADDR_LO;
      REG_ERR_ADDR_HI: csr_decode = SEL_ERR_ADDR_HI;
      REG_ERR_CNT:     csr_decode = SEL_ERR_CNT;
      default:         csr_decode = SEL_NONE;
    endcase
  endfunction

  function automatic logic csr_writable(rw_csr_sel_e sel);
    case (sel)
      SEL_CTRL, SEL_QSC, SEL_TO_EPOCH, SEL_TO_LIMIT, SEL_TBL_ADDR, SEL_TBL_DATA_LO,
      SEL_TBL_DATA_HI, SEL_TBL_STAT, SEL_ERR_STAT, SEL_ERR_IRQ_EN:
      csr_writable = 1'b1;
      default: csr_writable = 1'b0;
    endcase
  endfunction

endpackage
