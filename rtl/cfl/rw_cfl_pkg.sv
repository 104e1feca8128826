// =============================================================================
// rw_cfl_pkg.sv
// Conflict unit retry-list job records
// =============================================================================

package rw_cfl_pkg;

  import rw_pkg::*;

  // ---------------------------------------------------------------------------
  // List jobs
  // ---------------------------------------------------------------------------

  // A wait appends other to the list of head, a pass hands the lock of head
  // to its oldest waiter, a copy gives the list of head to the parked snoop
  // other, and a claim puts head and its waiters behind the snoop other
  typedef enum logic [1:0] {
    JOB_WAIT = 2'd0,
    JOB_PASS = 2'd1,
    JOB_COPY = 2'd2,
    JOB_CLAIM = 2'd3
  } rw_job_kind_e;

  typedef struct packed {
    rw_job_kind_e kind;
    rw_trk_t      head;
    rw_trk_t      other;
    logic         queued;
  } rw_job_t;

endpackage
