// Deparser bank state behind plain ports, with its registers brought out for the miter proofs.
module ppu_dprs_bank_state
  import ppu_pkg::*;
#(
    parameter int REST_W = 113
) (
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
    output logic [ ID_W-1:0]           release_id,

    // REGISTERS
    output logic              seen,
    output logic              old_seen,
    output logic [       1:0] switch_sent,
    output logic [       5:0] age,
    output logic              aged,
    output logic [REST_W-1:0] rest          // every other register
);

  ppu_dprs_bank_ports u_ports (
      .clk         (clk),
      .rst_n       (rst_n),
      .lane_pkt    (lane_pkt),
      .lane_bank   (lane_bank),
      .lane_id     (lane_id),
      .switch_req  (switch_req),
      .force_req   (force_req),
      .finished    (finished),
      .finals_made (finals_made),
      .finals_sent (finals_sent),
      .old_waiting (old_waiting),
      .entered     (entered),
      .entered_bank(entered_bank),
      .force_on    (force_on),
      .active      (active),
      .pending     (pending),
      .switch_done (switch_done),
      .loaded      (loaded),
      .release_req (release_req),
      .release_id  (release_id)
  );

  assign seen = u_ports.u_bank.seen_q;
  assign old_seen = u_ports.u_bank.old_seen_q;
  assign switch_sent = u_ports.u_bank.switch_q;
  assign age = u_ports.u_bank.age_q;
  assign aged = u_ports.u_bank.aged_q;

  assign rest = {
    u_ports.u_bank.entered_q,
    u_ports.u_bank.entered_bank_q,
    u_ports.u_bank.finished_q,
    u_ports.u_bank.last_id_q,
    u_ports.u_bank.old_id_q,
    u_ports.u_bank.inflight_q,
    u_ports.u_bank.old_q,
    u_ports.u_bank.counting_q,
    u_ports.u_bank.mark_q,
    u_ports.u_bank.finals_made_q,
    u_ports.u_bank.finals_sent_q,
    u_ports.u_bank.waiting_q,
    u_ports.u_bank.active_q,
    u_ports.u_bank.pending_q,
    u_ports.u_bank.loaded_q,
    u_ports.u_bank.done_q,
    u_ports.u_bank.forcing_q,
    u_ports.u_bank.force_q,
    u_ports.u_bank.release_q
  };

endmodule
