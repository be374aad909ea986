// Completed header windows from the receiver to the header queue.
interface ppu_win_if;
  import ppu_pkg::*;

  logic [SEGS-1:0] valid;  // packet order is index order
  win_t [SEGS-1:0] win;
  logic [     2:0] room;  // windows the queue takes this cycle, 0 to 4

  modport src(output valid, win, input room);

  modport dst(input valid, win, output room);

  modport mon(input valid, win, room);
endinterface
