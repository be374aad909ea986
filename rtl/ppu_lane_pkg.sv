// Types passed between the stages of a parse lane.
package ppu_lane_pkg;
  import ppu_pkg::*;

  localparam int MARK_W = OFF_W + 1;  // offset plus mark_const, up to 511
  localparam int LEN_W = 12;  // offset plus field x 8, up to 2,296

  // PARSE STATE
  // Travels with a packet from stage to stage. A stopped or accepted packet
  // keeps it unchanged to the lane end.
  typedef struct packed {
    logic [STAGE_W-1:0]     stop_stage;
    logic [ERR_CLASSES-1:0] flags;
    err_code_e              code;
    logic                   mark_set;
    logic [MARK_W-1:0]      mark;
    logic [CNT_W-1:0]       mpls;
    logic [CNT_W-1:0]       vlan;
    logic [OFF_W-1:0]       off;
    logic [STATE_W-1:0]     state;
    logic                   done;
  } parse_t;

  // Outcome of a stage whose wide action turns out to have bad parity.
  // It is built in c3 and taken one cycle later, when the data arrives.
  typedef struct packed {
    logic [STAGE_W-1:0]     stop_stage;
    logic [ERR_CLASSES-1:0] flags;
    err_code_e              code;
    logic                   mark_set;
    logic [MARK_W-1:0]      mark;
    logic [OFF_W-1:0]       off;
  } undo_t;

  typedef struct packed {
    undo_t  undo;
    parse_t parse;
  } rec_t;

  // Wide action read back at a stage, placed in the slot by the next stage
  typedef struct packed {
    wact_t wact;
    logic  valid;
  } fill_t;

  // Command fields of a maintenance slot
  typedef struct packed {
    logic               bad_parity;
    logic [IDX_W-1:0]   index;
    logic [STAGE_W-1:0] stage;
    logic [2:0]         parts;
    table_e             tbl;
    slot_op_e           op;
  } slot_cmd_t;

  // Table parity detections of one stage in one cycle
  typedef struct packed {
    logic [IDX_W-1:0] index;
    par_table_e       table_id;
    logic [1:0]       count;
  } par_evt_t;

endpackage
