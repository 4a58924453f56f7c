// Types shared by the assembler and its parts
package akb_assembler_pkg;
  import akb_pkg::*;

  localparam int unsigned MbBitsW = 20;
  localparam int unsigned BinCountW = 32;
  localparam int unsigned PadBytesW = 32;

  // bit item for the accumulator
  typedef struct packed {
    logic [FieldW-1:0]    data;
    logic [FieldLenW-1:0] len;
    logic                 start;
    logic                 last;
    logic                 sync;
    logic                 aborted;
    logic [TagW-1:0]      tag;
  } item_t;

  // Packet facts needed when its last beat leaves
  typedef struct packed {
    logic [TagW-1:0]    tag;
    logic               slice;
    logic               stat;
    logic               aborted;
    logic [MbAddrW-1:0] mb_count;
  } packet_info_t;

endpackage
