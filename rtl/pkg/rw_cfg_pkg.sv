// =============================================================================
// rw_cfg_pkg.sv
// Size set of the bridge, full or reduced
// =============================================================================

package rw_cfg_pkg;

  // ---------------------------------------------------------------------------
  // Size set
  // ---------------------------------------------------------------------------

  // The reduced set is chosen by defining RW_REDUCED for the whole build, so
  // that both ends of a link and the testbench see one configuration. The
  // proofs define RW_SMALL for a set that no product build uses.
`ifdef RW_SMALL
  localparam bit REDUCED      = 1'b1;
  localparam int N_OTRK       = 4;
  localparam int N_ITRK       = 4;
  localparam int N_SNP_OUT    = 1;
  localparam int N_SNP_IN     = 1;
  localparam int SF_SETS      = 4;
  localparam int N_SLOT       = 6;
  localparam int LNK_REQ_Q    = 3;
  localparam int LNK_DAT_Q    = 4;
  localparam int LNK_RSP_Q    = 4;
  localparam int LNK_SNP_Q    = 3;
`elsif RW_REDUCED
  localparam bit REDUCED      = 1'b1;
  localparam int N_OTRK       = 32;
  localparam int N_ITRK       = 32;
  localparam int N_SNP_OUT    = 4;
  localparam int N_SNP_IN     = 4;
  localparam int SF_SETS      = 512;
  localparam int N_SLOT       = 48;
  localparam int LNK_REQ_Q    = 32;
  localparam int LNK_DAT_Q    = 64;
  localparam int LNK_RSP_Q    = 68;
  localparam int LNK_SNP_Q    = 64;
`else
  localparam bit REDUCED      = 1'b0;
  localparam int N_OTRK       = 128;
  localparam int N_ITRK       = 128;
  localparam int N_SNP_OUT    = 8;
  localparam int N_SNP_IN     = 8;
  localparam int SF_SETS      = 4096;
  localparam int N_SLOT       = 192;
  localparam int LNK_REQ_Q    = 128;
  localparam int LNK_DAT_Q    = 192;
  localparam int LNK_RSP_Q    = 264;
  localparam int LNK_SNP_Q    = 128;
`endif

  localparam int SF_WAYS      = 8;
  // Largest link receive queue, which sets the width of the credit counters
  localparam int LNK_Q_MAX    = (LNK_RSP_Q > LNK_DAT_Q) ? LNK_RSP_Q : LNK_DAT_Q;
  localparam int TBL_DEPTH    = 1024;
  localparam int TBL_W        = 64;

  // Fabric receive credits, in messages (data in beats), in channel order
  localparam int FAB_REQ_Q    = 4;
  localparam int FAB_SNP_Q    = 4;
  localparam int FAB_RSP_Q    = 4;
  localparam int FAB_DAT_Q    = 8;
  localparam int FAB_RX_CRD[4] = '{FAB_REQ_Q, FAB_SNP_Q, FAB_RSP_Q, FAB_DAT_Q};

  // Engine output queues, one per fabric channel and link VC. Five events
  // lie between admission and commit, each with one push a queue at most.
  // The fabric data queue keeps a message until its line is read, so it
  // holds two in a stream of one line every second cycle.
  localparam int OUT_Q_AFULL  = 5;
  localparam int OUT_Q        = OUT_Q_AFULL + 1;
  localparam int OUT_DAT_Q    = OUT_Q_AFULL + 2;

  // ---------------------------------------------------------------------------
  // Tracker ID space
  // ---------------------------------------------------------------------------

  localparam int N_TRK        = N_OTRK + N_ITRK + N_SNP_OUT + N_SNP_IN;
  localparam int OTRK_BASE    = 0;
  localparam int ITRK_BASE    = N_OTRK;
  localparam int SNP_OUT_BASE = N_OTRK + N_ITRK;
  localparam int SNP_IN_BASE  = N_OTRK + N_ITRK + N_SNP_OUT;

  localparam int TRK_IDX_W    = $clog2(N_TRK);
  localparam int SLOT_IDX_W   = $clog2(N_SLOT);
  localparam int SF_SET_W     = $clog2(SF_SETS);
  localparam int SF_WAY_W     = $clog2(SF_WAYS);

  // Data buffer class minimums (outbound, inbound, snoop to peer, from peer)
  localparam int SLOT_MIN_OUT    = N_SLOT / 6;
  localparam int SLOT_MIN_IN     = N_SLOT / 6;
  localparam int SLOT_MIN_SNPOUT = N_SNP_OUT;
  localparam int SLOT_MIN_SNPIN  = N_SNP_IN;

endpackage
