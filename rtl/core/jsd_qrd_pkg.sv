// Working types and constants of the sorted QR.
package jsd_qrd_pkg;

  import jsd_pkg::*;

  // ARITHMETIC
  localparam int unsigned WORK_W = 28;  // working array component
  localparam int unsigned NORM_W = 36;
  localparam int unsigned NORM_SHIFT = 10;  // t(v) = v >> 10
  localparam int unsigned LEFT_FRAC = 8;  // fraction bits of H' in the working array
  localparam int unsigned IDENT_FRAC = 24;  // fraction bits of the identity part
  localparam int unsigned R_ROUND = 9;
  localparam int unsigned QH_ROUND = 8;
  localparam int unsigned CORDIC_ITERS = 18;
  localparam int unsigned ITERS_PER_STAGE = 1;
  localparam int unsigned ITER_STAGES = CORDIC_ITERS / ITERS_PER_STAGE;
  localparam int unsigned GAIN_W = 18;
  localparam logic [GAIN_W-1:0] CORDIC_GAIN = 18'd159188;  // inverse gain, 18 fraction bits

  // CAPACITIES
  localparam int unsigned NUM_STEPS = 4;  // physical column steps
  localparam int unsigned NUM_TAGS = 64;  // matrices and markers in flight
  localparam int unsigned TAG_W = $clog2(NUM_TAGS);
  localparam int unsigned COL_DEPTH = 128;  // each column buffer of a step
  localparam int unsigned COL_ADDR_W = $clog2(COL_DEPTH);
  localparam int unsigned HDR_DEPTH = 16;  // matrices waiting in front of a buffer
  localparam int unsigned NUM_COLS = NT_MAX + NR_MAX;
  localparam int unsigned LABEL_W = $clog2(NUM_COLS);
  localparam int unsigned COUNT_W = $clog2(COL_DEPTH + 1);
  localparam int unsigned HDR_COUNT_W = $clog2(HDR_DEPTH + 1);
  localparam int unsigned STREAM_W = LEVEL_W;
  localparam int unsigned SMALL_MAX = NR_MAX + 1;  // largest nt + nr of a small matrix

  typedef struct packed {
    logic signed [WORK_W-1:0] im;
    logic signed [WORK_W-1:0] re;
  } jsd_qrd_cval_t;

  // Row lanes of physical step p
  function automatic int step_rows(int p);
    return NR_MAX - 2 * p;
  endfunction

  // A large matrix runs steps 2p and 2p + 1 of the procedure on physical
  // step p, a small one runs step p there.
  function automatic logic is_large(logic [NT_W-1:0] nt, logic [NT_W-1:0] nr);
    return int'(nt) + int'(nr) > SMALL_MAX;
  endfunction

  // MATRIX HEADER IN FRONT OF A BUFFER
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [NT_W-1:0]       nt;
    logic [NT_W-1:0]       nr;
    logic                  big;    // large class
    logic [LEVEL_W-1:0]    k;      // step of the procedure
    logic [LABEL_W-1:0]    pivot;  // column label of the smallest norm
    logic [COL_ADDR_W-1:0] base;   // buffer address of the first column
  } jsd_qrd_hdr_t;

  // PER-COLUMN SIDEBAND THROUGH A STEP
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [NT_W-1:0]     nt;
    logic [NT_W-1:0]     nr;
    logic                big;
    logic [LEVEL_W-1:0]  k;
    logic [LABEL_W-1:0]  label;   // column position after the swap
    logic                pivot;
    logic                last;
    logic [NORM_W-1:0]   norm;
    logic [STREAM_W-1:0] stream;
  } jsd_qrd_side_t;

  // RESULT ROW
  // Each row is written by the step of that row. Later steps still swap
  // columns, so R is kept by stream and placed at the output.
  typedef struct packed {
    logic                   singular;
    logic [STREAM_W-1:0]    perm;
    jsd_qval_t [NR_MAX-1:0] qh;
    jsd_rval_t [NT_MAX-1:0] r;         // by original stream
  } jsd_qrd_row_t;

endpackage
