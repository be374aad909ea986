#ifndef PPU_DPI_H
#define PPU_DPI_H

// C functions for the testbench, imported with "DPI-C". Packed vectors are
// passed as svBitVecVal arrays (uint32_t, word 0 holds bits 31:0), so byte b
// of a window, PHV or segment is bits 8b+7:8b.
//
// SV declarations:
//
//   import "DPI-C" function int  ppu_graph_select(input int graph);
//   import "DPI-C" function int  ppu_load_parser(input int clear_unused);
//   import "DPI-C" function int  ppu_load_deparser(input int bank);
//   import "DPI-C" function int  ppu_load_entry(input int stage, input int index);
//   import "DPI-C" function int  ppu_load_addr(input int i);
//   import "DPI-C" function int  ppu_load_data(input int i);
//   import "DPI-C" function int  ppu_entry_valid(input int stage, input int index);
//   import "DPI-C" function int  ppu_entry_word(input int stage, input int index, input int word);
//   import "DPI-C" function int  ppu_start_word(input int word);
//   import "DPI-C" function void ppu_entry_bad_parity(input int stage, input int index, input int parts);
//   import "DPI-C" function void ppu_deparse_loaded(input int loaded);
//
//   import "DPI-C" function int  ppu_pkt_read(input string path);
//   import "DPI-C" function int  ppu_pkt_count();
//   import "DPI-C" function int  ppu_pkt_new(input int len);
//   import "DPI-C" function int  ppu_pkt_len(input int idx);
//   import "DPI-C" function void ppu_pkt_segment(input int idx, input int seg, output bit [511:0] data);
//   import "DPI-C" function void ppu_pkt_put_segment(input int idx, input int seg, input bit [511:0] data);
//   import "DPI-C" function void ppu_pkt_window(input int idx, output bit [2047:0] win);
//
//   import "DPI-C" function int  ppu_model_parse(input bit [2047:0] win, input int wlen, input int trunc,
//                                                input int id, input int port, input longint ts,
//                                                output bit [4095:0] phv, output bit [356:0] meta);
//   import "DPI-C" function int  ppu_model_parse_pkt(input int idx, input int id, input int port,
//                                                    input longint ts, output bit [4095:0] phv,
//                                                    output bit [356:0] meta);
//   import "DPI-C" function int  ppu_model_deparse(input bit [4095:0] phv, input bit [356:0] meta,
//                                                  input int idx);
//   import "DPI-C" function int  ppu_dp_len();
//   import "DPI-C" function int  ppu_dp_port();
//   import "DPI-C" function void ppu_dp_segment(input int seg, output bit [511:0] data, output bit [63:0] known);
//
//   import "DPI-C" function int  ppu_meta_compare(input bit [356:0] got, input bit [356:0] want);
//   import "DPI-C" function int  ppu_phv_compare(input bit [4095:0] got, input bit [4095:0] want);
//   import "DPI-C" function int  ppu_dissect_read(input string path, input int first);
//   import "DPI-C" function int  ppu_dissect_check(input int idx, input bit [4095:0] phv, input bit [356:0] meta);
//
// Typical use: ppu_graph_select(0), then ppu_load_parser(0) and issue the
// writes 0 to n-1 in order on AXI (every CMD write must complete before the
// next staging write), then ppu_load_deparser(1) likewise, because bank 0 is
// active after reset and its writes are refused.

#include <cstdint>

extern "C" {

// GRAPH AND LOADER
// ppu_graph_select builds graph 0 (fixed), 1 (tunnel) or 2 (tunnel with the
// inner payload mark) and returns 0, or -1 with a message. The load functions build a list of register writes and return
// its length. ppu_deparse_loaded tells the deparser model whether the active
// bank holds a program (it does after ppu_load_deparser).
int ppu_graph_select(int graph);
int ppu_load_parser(int clear_unused);
int ppu_load_deparser(int bank);
int ppu_load_entry(int stage, int index);
int ppu_load_addr(int i);
int ppu_load_data(int i);
int ppu_entry_valid(int stage, int index);
int ppu_entry_word(int stage, int index, int word);
int ppu_start_word(int word);
void ppu_entry_bad_parity(int stage, int index, int parts);
void ppu_deparse_loaded(int loaded);

// PACKETS
// ppu_pkt_read appends the packets of a generator file and returns the index
// of the first, or -1. Segment s holds packet bytes 64s to 64s+63, zero past
// the end.
int ppu_pkt_read(const char *path);
int ppu_pkt_count(void);
int ppu_pkt_new(int len);
int ppu_pkt_len(int idx);
void ppu_pkt_segment(int idx, int seg, uint32_t *data);
void ppu_pkt_put_segment(int idx, int seg, const uint32_t *data);
void ppu_pkt_window(int idx, uint32_t *win);

// MODEL
// The parse functions return err_code. ppu_model_deparse returns 0 sent,
// 1 dropped, 2 capacity error, 3 no program, -1 bad index. The egress packet
// stays available through ppu_dp_* until the next call. known has bit b clear
// where the model cannot tell the byte (an unmapped template byte).
int ppu_model_parse(const uint32_t *win, int wlen, int trunc, int id, int port, long long ts, uint32_t *phv,
                    uint32_t *meta);
int ppu_model_parse_pkt(int idx, int id, int port, long long ts, uint32_t *phv, uint32_t *meta);
int ppu_model_deparse(const uint32_t *phv, const uint32_t *meta, int idx);
int ppu_dp_len(void);
int ppu_dp_port(void);
void ppu_dp_segment(int seg, uint32_t *data, uint32_t *known);

// CHECKS
// Each prints one line per difference and returns the count.
// ppu_dissect_read gives dissection i to packet first + i and returns the
// number read, or -1.
int ppu_meta_compare(const uint32_t *got, const uint32_t *want);
int ppu_phv_compare(const uint32_t *got, const uint32_t *want);
int ppu_dissect_read(const char *path, int first);
int ppu_dissect_check(int idx, const uint32_t *phv, const uint32_t *meta);
}

#endif
