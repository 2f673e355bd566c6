// Sequencing core definitions

package pfh_seq_pkg;

  typedef enum logic [1:0] {
    GAP_OPEN      = 2'd0,
    GAP_REQUESTED = 2'd1,
    GAP_PUBLISHED = 2'd2,
    GAP_FILLING   = 2'd3
  } gap_state_e;

  typedef enum logic [3:0] {
    EV_NONE         = 4'd0,
    EV_PUB_ABANDON  = 4'd1,
    EV_HEAD_ABANDON = 4'd2,
    EV_HEAD_PUBLISH = 4'd3,
    EV_REQUEST      = 4'd4,
    EV_QUOTA        = 4'd5,
    EV_TABLE_FULL   = 4'd6,
    EV_SESSION_END  = 4'd7,
    EV_GIVE_BACK    = 4'd8,
    EV_LOST         = 4'd9,
    EV_PARKED       = 4'd10
  } event_e;

  typedef enum logic [2:0] {
    OUT_NONE  = 3'd0,
    OUT_DROP  = 3'd1,
    OUT_EMIT  = 3'd2,
    OUT_STORE = 3'd3,
    OUT_DEFER = 3'd4,
    OUT_WAIT  = 3'd5,
    OUT_STATE = 3'd6
  } outcome_e;

  typedef enum logic [3:0] {
    RUN_FILL        = 4'd0,
    RUN_DIRECT      = 4'd1,
    RUN_HEAD_FILL   = 4'd2,
    RUN_PUBLISHED   = 4'd3,
    RUN_NEW_GAP     = 4'd4,
    RUN_APPEND      = 4'd5,
    RUN_IN_ORDER    = 4'd6,
    RUN_NEW_SESSION = 4'd7,
    RUN_NEW_AHEAD   = 4'd8
  } run_e;

  typedef enum logic [2:0] {
    DROP_QUIET     = 3'd0,
    DROP_DUPLICATE = 3'd1,
    DROP_LATE      = 3'd2,
    DROP_NO_ROOM   = 3'd3,
    DROP_MALFORMED = 3'd4
  } drop_e;

endpackage
