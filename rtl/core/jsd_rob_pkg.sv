// Entry layouts shared by the reorder buffer and its sub-units.
package jsd_rob_pkg;
  import jsd_pkg::*;

  localparam int unsigned ROW_W = LLR_LANES * 8;  // one result beat, or the hard result
  localparam int unsigned BEAT_W = 3;
  localparam int unsigned MAX_BEATS = (BITS_MAX + LLR_LANES - 1) / LLR_LANES;
  localparam int unsigned ROWS = ROB_DEPTH * MAX_BEATS;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned OFFSET_W = 7;  // bit or byte position in a record, 0 to 96
  localparam int unsigned T_W = 7;  // llr_shift + 2E, up to 93
  localparam int unsigned INDEX_W = LEVEL_BITS_MAX;
  localparam int unsigned HARD_METRIC_LSB = 0;
  localparam int unsigned HARD_EXP_LSB = METRIC_W;
  localparam int unsigned HARD_INDEX_LSB = METRIC_W + EXP_W;

  // READ BY TAG FOR EVERY RESULT BEAT
  typedef struct packed {
    logic [SIGMA_W-1:0]              sigma2inv;
    logic [T_W-1:0]                  shift;
    logic [CLIP_W-1:0]               clip;
    logic                            out_hard;
    logic [NT_W-1:0]                 nt;
    logic [EXP_W-1:0]                exponent;
    logic [NT_MAX-1:0][QAM_W-1:0]    level_code;    // QAM code of level k+1
    logic [NT_MAX-1:0][OFFSET_W-1:0] level_offset;  // first bit of level k+1 in level-major order
    logic [NT_MAX-1:0][LEVEL_W-1:0]  stream_level;  // level minus one that detects stream s
  } jsd_rob_scale_meta_t;

  // READ AT RELEASE
  typedef struct packed {
    logic [OFFSET_W-1:0]             nbytes;
    logic                            out_hard;
    logic [NT_W-1:0]                 nt;
    logic [NT_MAX-1:0][OFFSET_W-1:0] stream_end;    // byte after stream s in the record
    logic [NT_MAX-1:0][OFFSET_W:0]   stream_shift;  // level-major position minus record position
  } jsd_rob_out_meta_t;

  // ROW OF A BEAT
  function automatic logic [ROW_ADDR_W-1:0] row_address(input logic [ROB_W-1:0] tag,
                                                        input logic [BEAT_W-1:0] beat);
    return ROW_ADDR_W'(tag) * ROW_ADDR_W'(MAX_BEATS) + ROW_ADDR_W'(beat);
  endfunction

endpackage
