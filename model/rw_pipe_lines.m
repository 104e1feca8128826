-- =============================================================================
-- rw_pipe_lines.m
-- Pipeline model sizes for victims and resends
-- =============================================================================

-- Two request trackers and one snoop entry on three lines, two of which
-- share the one way of set 0, so a request can evict the other's line or
-- find no unpinned way

const
  N_REQ  : 2;
  N_TRK  : 3;
  N_LINE : 3;
  N_SET  : 2;

