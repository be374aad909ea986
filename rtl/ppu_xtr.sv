// Field extraction of one stage into one PHV slice.
module ppu_xtr
  import ppu_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  logic  [    LA_W-1:0] la,
    input  xctl_t                xctl,
    input  logic                 hv_en,
    input  logic  [HV_IDX_W-1:0] hv_idx,
    input  logic  [   CNT_W-1:0] vlan_cnt,
    input  logic  [   CNT_W-1:0] mpls_cnt,
    output xres_t                res
);

  // The network takes all but the last cycle, which is left for the
  // constants and the stack shift ahead of the output register.
  localparam int XBENES_COLS = XBENES_CTL_W / (XBENES_N / 2);
  localparam int XBENES_LAT = XTR_LAT - 1;
  localparam int XBENES_COLS_PER_STAGE = (XBENES_COLS + XBENES_LAT - 1) / XBENES_LAT;

  localparam int CONST_BYTES = $bits(xctl.const_mask);
  localparam int BYTE_POS_W = $clog2(SLICE_BYTES);  // slice byte index, wraps at 32
  localparam int SHIFT_W = 2 * CNT_W;

  typedef struct packed {
    logic [SLICE_W-1:0]     const_data;
    logic [SLICE_BYTES-1:0] const_sel;
    logic [SHIFT_W-1:0]     shift;       // element offset in bytes
    logic [HV_IDX_W-1:0]    hv_idx;
    logic                   hv_en;
    logic [SLICE_BYTES-1:0] byte_mask;
    logic [SLICE_IDX_W-1:0] slice;
  } side_t;

  // ROUTING NETWORK
  logic [LA_W-1:0] routed;
  logic            unused_upper;  // outputs past the slice

  ppu_benes #(
      .PORTS         (XBENES_N),
      .WIDTH         (8),
      .COLS_PER_STAGE(XBENES_COLS_PER_STAGE)
  ) u_benes (
      .clk (clk),
      .din (la),
      .ctl (xctl.benes),
      .dout(routed)
  );

  assign unused_upper = ^routed[LA_W-1:SLICE_W];

  // STACK ELEMENT OFFSET
  logic [CNT_W-1:0] element;

  always_comb begin
    case (xctl.stack_sel)
      STK_VLAN: element = vlan_cnt;
      STK_MPLS: element = mpls_cnt;
      default:  element = '0;
    endcase
  end

  // CONSTANT PLACEMENT
  side_t side_in;

  always_comb begin
    side_in.const_data = '0;
    side_in.const_sel  = '0;
    for (int k = 0; k < CONST_BYTES; k++) begin
      logic [BYTE_POS_W-1:0] pos;
      pos = xctl.const_pos + BYTE_POS_W'(k);
      if (xctl.const_mask[k]) begin
        side_in.const_sel[pos]       = 1'b1;
        side_in.const_data[8*pos+:8] = xctl.const_val[8*k+:8];
      end
    end
    side_in.shift     = element * xctl.stack_stride;
    side_in.hv_idx    = hv_idx + HV_IDX_W'(element);
    side_in.hv_en     = hv_en;
    side_in.byte_mask = xctl.byte_mask;
    side_in.slice     = xctl.slice;
  end

  // SIDEBAND DELAY
  side_t side_q [XBENES_LAT];
  logic  valid_q[XBENES_LAT];

  always_ff @(posedge clk) begin
    side_q[0] <= side_in;
    for (int i = 1; i < XBENES_LAT; i++) begin
      side_q[i] <= side_q[i-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < XBENES_LAT; i++) begin
        valid_q[i] <= 1'b0;
      end
    end else begin
      valid_q[0] <= in_valid;
      for (int i = 1; i < XBENES_LAT; i++) begin
        valid_q[i] <= valid_q[i-1];
      end
    end
  end

  // CONSTANTS AND STACK SHIFT
  side_t                   side;
  logic  [    SLICE_W-1:0] merged;
  logic  [    SLICE_W-1:0] shifted_data;
  logic  [SLICE_BYTES-1:0] shifted_mask;

  assign side = side_q[XBENES_LAT-1];

  always_comb begin
    for (int b = 0; b < SLICE_BYTES; b++) begin
      merged[8*b+:8] = side.const_sel[b] ? side.const_data[8*b+:8] : routed[8*b+:8];
    end
    if (side.shift >= SHIFT_W'(SLICE_BYTES)) begin
      shifted_data = '0;
      shifted_mask = '0;
    end else begin
      shifted_data = merged << {side.shift[BYTE_POS_W-1:0], 3'b000};
      shifted_mask = side.byte_mask << side.shift[BYTE_POS_W-1:0];
    end
  end

  // RESULT REGISTER
  always_ff @(posedge clk) begin
    res.hv_idx <= side.hv_idx;
    res.hv_en  <= side.hv_en;
    res.data   <= shifted_data;
    res.mask   <= shifted_mask;
    res.slice  <= side.slice;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res.valid <= 1'b0;
    end else begin
      res.valid <= valid_q[XBENES_LAT-1];
    end
  end

endmodule
