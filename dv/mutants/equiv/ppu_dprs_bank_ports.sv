// Plain ports around the deparser bank state, for its equivalence proofs.
module ppu_dprs_bank_ports
  import ppu_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [      1:0]           lane_pkt,
    input  logic [      1:0]           lane_bank,
    input  logic [      1:0][ID_W-1:0] lane_id,
    input  logic                       switch_req,
    input  logic                       force_req,
    input  logic [      2:0]           finished,
    input  logic [      7:0]           finals_made,
    input  logic [      7:0]           finals_sent,
    input  logic                       old_waiting,
    output logic [      1:0]           entered,
    output logic                       entered_bank,
    output logic                       force_on,
    output logic                       active,
    output logic                       pending,
    output logic                       switch_done,
    output logic [BANKS-1:0]           loaded,
    output logic                       release_req,
    output logic [ ID_W-1:0]           release_id
);

  ppu_lane_if lanes ();
  ppu_dcfg_if dcfg ();

  // Only the packet flag, bank and ID of a lane entry reach the bank state
  always_comb begin
    lanes.lane = '0;
    for (int k = 0; k < 2; k++) begin
      lanes.lane[k].pkt = lane_pkt[k];
      lanes.lane[k].bank = lane_bank[k];
      lanes.lane[k].meta.id = lane_id[k];
    end
  end

  assign dcfg.switch_req = switch_req;
  assign dcfg.force_req  = force_req;
  assign active          = dcfg.active;
  assign pending         = dcfg.pending;
  assign switch_done     = dcfg.switch_done;
  assign loaded          = dcfg.loaded;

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
