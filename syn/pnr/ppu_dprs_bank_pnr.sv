// Deparser bank unit with the lane entries and the register port on plain ports.
module ppu_dprs_bank_pnr
  import ppu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LANE ENTRIES
    input logic [1:0]           lane_pkt,
    input logic [1:0][ID_W-1:0] lane_id,

    // REGISTER PORT
    input  logic             switch_req,
    input  logic             force_req,
    output logic             active,
    output logic             pending,
    output logic             switch_done,
    output logic [BANKS-1:0] loaded,

    // REALIGNER
    input  logic [     2:0] finished,
    input  logic [     7:0] finals_made,
    input  logic [     7:0] finals_sent,
    input  logic            old_waiting,
    output logic [     1:0] entered,
    output logic            entered_bank,
    output logic            force_on,
    output logic            release_req,
    output logic [ID_W-1:0] release_id
);

  ppu_lane_if lanes ();
  ppu_dcfg_if dcfg ();

  // The bank unit reads only the packet flag and the ID of each lane entry
  always_comb begin
    lanes.lane = '0;
    for (int k = 0; k < 2; k++) begin
      lanes.lane[k].pkt     = lane_pkt[k];
      lanes.lane[k].meta.id = lane_id[k];
    end
  end

  // Program writes and the time registers belong to the program unit
  assign dcfg.we              = 1'b0;
  assign dcfg.wbank           = 1'b0;
  assign dcfg.waddr           = '0;
  assign dcfg.wdata           = '0;
  assign dcfg.re              = 1'b0;
  assign dcfg.rbank           = 1'b0;
  assign dcfg.raddr           = '0;
  assign dcfg.switch_req      = switch_req;
  assign dcfg.force_req       = force_req;
  assign dcfg.ptp_delay       = '0;
  assign dcfg.ptp_byte_time   = '0;
  assign dcfg.ts_egress_delay = '0;
  assign active               = dcfg.active;
  assign pending              = dcfg.pending;
  assign switch_done          = dcfg.switch_done;
  assign loaded               = dcfg.loaded;

  ppu_dprs_bank u_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .lanes       (lanes.mon),
      .dcfg        (dcfg.dprs),
      .finished    (finished),
      .finals_made (finals_made),
      .finals_sent (finals_sent),
      .old_waiting (old_waiting),
      .entered     (entered),
      .entered_bank(entered_bank),
      .force_on    (force_on),
      .release_req (release_req),
      .release_id  (release_id)
  );

endmodule
