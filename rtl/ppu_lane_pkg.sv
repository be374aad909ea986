// Types passed between the stages of a parse lane.
package ppu_lane_pkg;
  import ppu_pkg::*;

  // WIDTHS
  localparam int LANES = 2;
  localparam int MARK_W = OFF_W + 1;  // offset plus mark_const, up to 511
  localparam int LEN_W = 12;  // offset plus field x 8, up to 2,296
  localparam int FIELD_W = 8;  // length field, at most one byte
  localparam int LEN_SHIFT_W = $clog2(FIELD_W);
  localparam int LEN_WIDTH_W = $clog2(FIELD_W + 1);
  localparam int PARTS = PART_WACT + 1;  // entry parts named by a slot
  localparam int PARITY_COUNT_W = 2;  // up to three detections a stage

  // PARSE STATE
  // A stopped or accepted packet carries its state unchanged to the lane end.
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

  // Outcome of a stage whose wide action has bad parity. It is built in c3
  // and taken one cycle later, when the wide action data arrives.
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

  // MAINTENANCE SLOTS
  typedef struct packed {
    wact_t wact;   // read back by the stage before
    logic  valid;
  } fill_t;

  typedef struct packed {
    logic               bank;
    logic               bad_parity;
    logic [IDX_W-1:0]   index;
    logic [STAGE_W-1:0] stage;
    logic [PARTS-1:0]   parts;
    table_e             tbl;
    slot_op_e           op;
  } slot_cmd_t;

  // PARITY DETECTIONS
  typedef struct packed {
    logic                      bank;
    logic [IDX_W-1:0]          index;
    par_table_e                table_id;
    logic [PARITY_COUNT_W-1:0] count;
  } par_evt_t;

endpackage
