module tb_mau
  import ppu_pkg::*;
  import tb_dpi_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  longint               cycle,

  input  logic [1:0]           phv_valid,
  input  logic [2*PHV_W-1:0]   phv_data,
  input  logic [2*META_W-1:0]  phv_meta,

  output logic [1:0]           rtn_valid,
  input  logic                 rtn_ready,
  output logic [2*PHV_W-1:0]   rtn_data,
  output logic [2*META_W-1:0]  rtn_meta
);

  // Return faults, as the model numbers them
  localparam int FAULT_WITHHOLD  = 1;
  localparam int FAULT_DUPLICATE = 2;
  localparam int FAULT_WRONG_ID  = 3;
  localparam int FAULT_GROUP     = 5;   // the bench hands out the returns one by one
  localparam int FLUSH_IDLE      = 400; // cycles without a PHV before held-back returns go out

  import "DPI-C" function int tb_mau_next(output bit [PHV_W-1:0] data, output bit [META_W-1:0] meta);
  import "DPI-C" function int tb_mau_flush();
  import "DPI-C" function int tb_mc_idle();
  import "DPI-C" function int tb_mau_stray_ready();

  typedef struct {
    bit [PHV_W-1:0]  data;
    bit [META_W-1:0] meta;
    longint          due;
    bit              isolate;   // offered only once the egress owes nothing
  } entry_t;

  int  delay_min     = 4;
  int  delay_max     = 24;
  int  stall_percent = 0;
  int  pair_percent  = 75;     // a ready pair goes out as two slots
  bit  check         = 1'b1;

  entry_t queue[$];
  longint last_due;
  int     phvs;
  int     returns;
  int     faults;
  int     phv_failures;
  int     backlog_max;
  longint phv_last;

  // Returns of a group, and any held back for it, all due together
  task automatic queue_group(input longint due);
    entry_t next;
    int     kind;
    forever begin
      kind = tb_mau_next(next.data, next.meta);
      if (kind == 0) break;
      next.due     = due;
      next.isolate = kind == 2;
      queue.push_back(next);
    end
  endtask

  // PHV CAPTURE
  always @(posedge clk) begin
    entry_t entry;
    longint due;
    int     fault;

    if (!rst_n) begin
      queue.delete();
      last_due = 0;
    end else begin
      if (phv_valid[1] && !phv_valid[0]) fail($sformatf("phv_valid[1] without phv_valid[0] at cycle %0d", cycle));
      for (int k = 0; k < 2; k++) begin
        if (phv_valid[k] !== 1'b1) continue;
        entry.data = phv_data[k*PHV_W +: PHV_W];
        entry.meta = phv_meta[k*META_W +: META_W];
        phvs++;
        if (check && tb_phv_check(entry.data, entry.meta, cycle) != 0) begin
          phv_failures++;
          fail($sformatf("PHV of packet %0d differs from the model at cycle %0d", entry.meta[ID_W-1:0], cycle));
        end
        fault = tb_mau_edit(entry.data, entry.meta);
        due = cycle + longint'($urandom_range(delay_max, delay_min));
        if (due < last_due) due = last_due;
        entry.due = due;
        last_due = due;
        entry.isolate = 1'b0;
        case (fault)
          FAULT_GROUP: queue_group(entry.due);
          FAULT_WITHHOLD: faults++;
          FAULT_DUPLICATE: begin
            queue.push_back(entry);
            queue.push_back(entry);
            faults++;
          end
          FAULT_WRONG_ID: begin
            entry.meta[ID_W-1] = ~entry.meta[ID_W-1];
            queue.push_back(entry);
            faults++;
          end
          default: queue.push_back(entry);
        endcase
      end
      if (tb_mau_stray_ready() != 0) queue_group(cycle);
      if (|phv_valid) phv_last = cycle;
      if (cycle - phv_last > FLUSH_IDLE && tb_mau_flush() > 0) begin
        queue_group(cycle);
        phv_last = cycle;
      end
      if (queue.size() > backlog_max) backlog_max = queue.size();
    end
  end

  // RETURN PORT
  always @(posedge clk) begin
    entry_t first;
    entry_t second;
    bit     pair;

    if (!rst_n) begin
      rtn_valid <= '0;
      rtn_data  <= '0;
      rtn_meta  <= '0;
      // A stray return set up in the last reset cycle is offered from its
      // edge, so it waits on the port in the first cycle after reset.
      if (tb_mau_stray_ready() != 0 && tb_mau_next(first.data, first.meta) != 0) begin
        rtn_valid[0]          <= 1'b1;
        rtn_data[0 +: PHV_W]  <= first.data;
        rtn_meta[0 +: META_W] <= first.meta;
      end
    end else if (!(rtn_valid[0] && !rtn_ready)) begin
      if (rtn_valid[0]) begin
        returns += rtn_valid[1] ? 2 : 1;
      end
      rtn_valid <= '0;
      if (queue.size() > 0 && queue[0].due <= cycle && $urandom_range(99) >= stall_percent &&
          (!queue[0].isolate || tb_mc_idle() != 0)) begin
        first = queue.pop_front();
        pair = queue.size() > 0 && queue[0].due <= cycle && !queue[0].isolate && $urandom_range(99) < pair_percent;
        rtn_valid[0]               <= 1'b1;
        rtn_data[0 +: PHV_W]       <= first.data;
        rtn_meta[0 +: META_W]      <= first.meta;
        rtn_data[PHV_W +: PHV_W]   <= '0;
        rtn_meta[META_W +: META_W] <= '0;
        if (pair) begin
          second = queue.pop_front();
          rtn_valid[1]               <= 1'b1;
          rtn_data[PHV_W +: PHV_W]   <= second.data;
          rtn_meta[META_W +: META_W] <= second.meta;
        end
      end
    end
  end

  initial begin
    last_due     = 0;
    phvs         = 0;
    returns      = 0;
    faults       = 0;
    phv_failures = 0;
    backlog_max  = 0;
    phv_last     = 0;
  end

  function automatic int pending();
    return queue.size() + (rtn_valid[0] ? 1 : 0) + (rtn_valid[1] ? 1 : 0);
  endfunction

endmodule
