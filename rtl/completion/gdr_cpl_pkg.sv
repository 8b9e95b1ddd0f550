// Completion writer definitions

package gdr_cpl_pkg;

  import gdr_pkg::*;

  // Every constant is read by some of the unit's modules, not by every top that lints this
  // package
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned CQS = 2 ** CQN_W;
  localparam int unsigned VECTORS = 2 ** VEC_W;
  localparam int unsigned SEQ_W = 16;  // entry writes, counted modulo 2^16
  localparam int unsigned MSI_BYTES = 4;
  localparam int unsigned TABLE_WORDS = 8;
  /* verilator lint_on UNUSEDPARAM */

  // Indirect table words as the register file shows them, word 0 in bits 31:0. The same
  // shape as the register file's own type, kept here because this unit is compiled first.
  typedef logic [TABLE_WORDS-1:0][31:0] cpl_words_t;

  // CQ table entry as kept on chip
  typedef struct packed {
    logic        valid;
    logic [3:0]  log_size;
    logic [7:0]  vector;
    logic [57:0] base;      // ring base bits 63:6
    logic [15:0] written;   // entries taken, modulo 2^16
    logic [15:0] consumer;
    logic        armed;
    logic        overflow;
  } cq_entry_t;

  // MSI vector entry as kept on chip
  typedef struct packed {
    logic [61:0] addr;     // bits 63:2
    logic [31:0] data;
    logic        mask;
    logic        pending;
  } msi_entry_t;

  // Vector raise, issued once every entry write counted before it has its response
  typedef struct packed {
    logic [VEC_W-1:0] vector;
    logic [SEQ_W-1:0] after;
  } msi_event_t;

  // One beat written to host memory
  typedef struct packed {
    logic [ADDR_W-1:0]    addr;
    logic [DMA_LEN_W-1:0] len;
    logic [DATA_W-1:0]    data;
    logic [KEEP_W-1:0]    strb;
  } cpl_write_t;

endpackage
