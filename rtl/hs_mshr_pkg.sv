// MSHR file types shared by its submodules

package hs_mshr_pkg;

  // What a live MSHR waits for
  typedef enum logic [2:0] {
    ST_FILL       = 3'd0,  // fetch and fill
    ST_PRIMARY    = 3'd1,  // replay of a write or atomic primary after its fill
    ST_LIST       = 3'd2,  // targets leave from the list head
    ST_INVAL      = 3'd3,  // invalidate of a failed fill to send
    ST_INVAL_WAIT = 3'd4,  // invalidate sent, commit awaited
    ST_REARM_WAIT = 3'd5   // re-arm sent, commit awaited
  } hs_mshr_state_e;

  // What a replay is
  typedef enum logic [2:0] {
    KIND_PRIMARY = 3'd0,
    KIND_INVAL   = 3'd1,
    KIND_MERGED  = 3'd2,  // into the filled way
    KIND_SERVED  = 3'd3,
    KIND_ERROR   = 3'd4,
    KIND_REARM   = 3'd5
  } hs_replay_kind_e;

endpackage
