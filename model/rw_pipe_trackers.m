-- =============================================================================
-- rw_pipe_trackers.m
-- Pipeline model sizes for runs of events on one line
-- =============================================================================

-- Three request trackers and two snoop entries on one line, enough events
-- to keep select away from a woken holder while a snoop keyed on it
-- commits, and to park two snoops on one holder

const
  N_REQ  : 3;
  N_TRK  : 5;
  N_LINE : 1;
  N_SET  : 1;

