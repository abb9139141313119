// Shared widths, codes and inter-unit records of the detector.
package jsd_pkg;

  // SIZES
  localparam int unsigned NT_MAX = 8;
  localparam int unsigned NR_MAX = 8;
  localparam int unsigned NUM_ENGINES = 12;
  localparam int unsigned NUM_CTX = 4;  // contexts per engine
  localparam int unsigned NUM_CONTEXTS = NUM_ENGINES * NUM_CTX;
  localparam int unsigned RING_DEPTH = 64;
  localparam int unsigned NUM_SLOTS = 64;
  localparam int unsigned ROB_DEPTH = 64;
  localparam int unsigned PAM_MAX = 64;
  localparam int unsigned BITS_MAX = 96;  // bits per vector
  localparam int unsigned LEVEL_BITS_MAX = 12;  // bits per symbol
  localparam int unsigned LLR_LANES = 16;

  // WIDTHS
  localparam int unsigned JOB_W = 6;
  localparam int unsigned IDX_W = 7;  // ring index with wrap bit
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned ROB_W = 6;
  localparam int unsigned ENG_W = 4;
  localparam int unsigned CTX_W = 2;
  localparam int unsigned LEVEL_W = 3;  // level minus one
  localparam int unsigned NT_W = 4;
  localparam int unsigned QAM_W = 3;
  localparam int unsigned PAM_W = 6;
  localparam int unsigned SAMPLE_W = 16;  // H and y components
  localparam int unsigned WORD_W = 32;  // one complex sample
  localparam int unsigned R_W = 18;
  localparam int unsigned QH_W = 18;
  localparam int unsigned YBAR_W = 28;
  localparam int unsigned PSUM_W = 30;  // partial sums b
  localparam int unsigned METRIC_W = 24;
  localparam int unsigned LLR_W = 8;
  localparam int unsigned CLIP_W = 7;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned SIGMA_W = 16;
  localparam int unsigned EXP_W = 4;
  localparam int unsigned BUDGET_W = 11;  // 0 to 1024
  localparam int unsigned NSC_W = 16;
  localparam int unsigned REUSE_W = 8;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXIS_DATA_W = 64;
  localparam int unsigned RECIP_MANT_W = 16;
  localparam int unsigned RECIP_SHIFT_W = 6;
  localparam int unsigned DESC_W = 256;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned CHUNK_BYTES = 16;  // output chunk of the reorder buffer

  localparam logic [METRIC_W-1:0] METRIC_MAX = '1;
  localparam logic [15:0] BUDGET_UNBOUNDED = 16'hFFFF;
  localparam int unsigned BUDGET_LIMIT = 1024;
  localparam int unsigned SINGULAR_LIMIT = 16;  // diagonal of R below this is singular

  // AXI IDS
  localparam logic [AXI_ID_W-1:0] AXI_ID_H = 4'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_Y = 4'd1;
  localparam logic [AXI_ID_W-1:0] AXI_ID_WR = 4'd2;

  // STREAM KINDS
  typedef enum logic [1:0] {
    KIND_H     = 2'd0,
    KIND_Y     = 2'd1,
    KIND_SIGMA = 2'd2,
    KIND_RSVD  = 2'd3
  } jsd_kind_e;

  // REGISTER OFFSETS
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_PROD_IDX = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_CONS_IDX = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ABORT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_STAT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_PERF_CTRL = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_CYCLES_LO = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_CYCLES_HI = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_BUSY_LO = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_BUSY_HI = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_PAIRS_LO = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_PAIRS_HI = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_VECTORS = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_STAT = 12'h400;
  localparam logic [APB_ADDR_W-1:0] REG_RING = 12'h800;

  localparam logic [31:0] ID_VALUE = 32'h4A53_4400;
  localparam logic [15:0] VERSION_VALUE = 16'h0101;

  // STATUS WORD BITS
  localparam int unsigned STAT_DONE = 8;
  localparam int unsigned STAT_ABORTED = 9;
  localparam int unsigned STAT_BAD_DESC = 10;
  localparam int unsigned STAT_SINGULAR = 11;
  localparam int unsigned STAT_BUS_ERR = 12;

  // IRQ BITS
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_SINGULAR = 2;

  // KILL CAUSES
  typedef enum logic [1:0] {
    KILL_NONE  = 2'd0,
    KILL_ABORT = 2'd1,
    KILL_BUS   = 2'd2
  } jsd_kill_e;

  // DESCRIPTOR AS STORED IN THE RING
  typedef struct packed {
    logic [7:0]  rsvd7;
    logic [7:0]  o_addr_hi;
    logic [7:0]  y_addr_hi;
    logic [7:0]  h_addr_hi;
    logic [31:0] o_addr_lo;
    logic [31:0] y_addr_lo;
    logic [31:0] h_addr_lo;
    logic [31:0] qam;  // 4 bits per stream
    logic [7:0]  rsvd2;
    logic [7:0]  reuse;
    logic [15:0] nsc;
    logic [15:0] sigma2inv;
    logic [15:0] budget;
    logic [1:0]  rsvd0c;
    logic [5:0]  llr_shift;
    logic        rsvd0b;
    logic [6:0]  clip;
    logic [3:0]  rsvd0a;
    logic        lookahead;
    logic        irq;
    logic        sigma_mode;
    logic        out_mode;
    logic [3:0]  nr;
    logic [3:0]  nt;
  } jsd_desc_t;

  // PER-JOB PARAMETERS AFTER THE CHECKS
  typedef struct packed {
    logic [NT_W-1:0]               nt;  // 1 to 8
    logic [NT_W-1:0]               nr;
    logic [NT_MAX-1:0][QAM_W-1:0]  qam;  // code per stream, original order
    logic                          out_hard;
    logic                          sigma_per_sc;
    logic                          irq;
    logic [CLIP_W-1:0]             clip;
    logic [SHIFT_W-1:0]            llr_shift;
    logic                          unbounded;
    logic [BUDGET_W-1:0]           budget;
    logic                          lookahead;  // bisecting probe in horizontal search
    logic [SIGMA_W-1:0]            sigma2inv;
    logic [NSC_W-1:0]              nsc;
    logic [REUSE_W-1:0]            reuse;
  } jsd_params_t;

  // JOB LAUNCH, CSR TO MOVER
  typedef struct packed {
    logic [JOB_W-1:0]  job;
    logic              bad;
    jsd_params_t       params;
    logic [ADDR_W-1:0] h_addr;
    logic [ADDR_W-1:0] y_addr;
    logic [ADDR_W-1:0] o_addr;
  } jsd_launch_t;

  // SLOT ALLOCATION, MOVER TO HBUF
  typedef struct packed {
    logic [JOB_W-1:0]   job;
    logic [NT_W-1:0]    nt;
    logic [NT_W-1:0]    nr;
    logic [REUSE_W-1:0] nvec;  // vectors of the group, the slot's reference count
  } jsd_alloc_t;

  // H BEAT, MOVER TO HBUF STAGING, COLUMN-MAJOR WORDS
  typedef struct packed {
    logic [JOB_W-1:0]            job;
    logic [SLOT_W-1:0]           slot;
    logic                        eoj;  // H path end of job, carries no data
    logic                        last;  // last beat of the matrix
    logic [3:0][WORD_W-1:0]      data;  // word 0 in [31:0]
  } jsd_hbeat_t;

  // H BEAT, HBUF STAGING TO QRD
  typedef struct packed {
    logic [JOB_W-1:0]            job;
    logic [SLOT_W-1:0]           slot;
    logic [NT_W-1:0]             nt;
    logic [NT_W-1:0]             nr;
    logic                        eoj;
    logic                        first;
    logic                        last;
    logic [3:0][WORD_W-1:0]      data;
  } jsd_qin_t;

  // REDUCED MATRIX
  typedef struct packed {
    logic                      zero;  // diagonal is 0
    logic [RECIP_MANT_W-1:0]   mant;  // 1/c close to mant * 2^-shift, mant in [2^15, 2^16)
    logic [RECIP_SHIFT_W-1:0]  shift;
  } jsd_recip_t;

  typedef struct packed {
    logic signed [R_W-1:0] im;
    logic signed [R_W-1:0] re;
  } jsd_rval_t;

  typedef struct packed {
    logic signed [QH_W-1:0] im;
    logic signed [QH_W-1:0] re;
  } jsd_qval_t;

  typedef struct packed {
    logic signed [YBAR_W-1:0] im;
    logic signed [YBAR_W-1:0] re;
  } jsd_yval_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } jsd_sample_t;

  // R SLOT CONTENTS
  typedef struct packed {
    logic [EXP_W-1:0]                         exponent;
    logic [NT_MAX-1:0][LEVEL_W-1:0]           perm;  // stream at level k+1
    logic [NT_MAX-1:0]                        singular;
    jsd_recip_t [NT_MAX-1:0]                  recip;
    jsd_rval_t [NT_MAX-1:0][NT_MAX-1:0]       r;  // [row][column], column at or past row
  } jsd_rslot_t;

  typedef struct packed {
    logic [EXP_W-1:0]                         exponent;
    jsd_qval_t [NT_MAX-1:0][NR_MAX-1:0]       qh;  // [row][antenna]
  } jsd_qslot_t;

  // QRD RESULT, QRD TO HBUF
  typedef struct packed {
    logic [JOB_W-1:0]  job;
    logic [SLOT_W-1:0] slot;
    logic              eoj;  // H path marker leaving the QR
    jsd_rslot_t        rs;
    jsd_qslot_t        qs;
  } jsd_qout_t;

  // PER-VECTOR SEARCH PARAMETERS
  typedef struct packed {
    logic [NT_W-1:0]              nt;
    logic [NT_MAX-1:0][QAM_W-1:0] qam;  // original stream order
    logic                         out_hard;
    logic [CLIP_W-1:0]            clip;
    logic [SHIFT_W-1:0]           llr_shift;
    logic                         unbounded;
    logic [BUDGET_W-1:0]          budget;
    logic                         lookahead;
  } jsd_vparams_t;

  // Y RECORD, MOVER TO QHY
  typedef struct packed {
    logic [JOB_W-1:0]               job;
    logic [NSC_W-1:0]               sc;
    logic [SLOT_W-1:0]              slot;
    logic                           eoj;  // y path end of job, carries no data
    logic                           bad;  // with eoj, the job was a bad descriptor
    logic                           group_last;  // last vector of its group
    jsd_vparams_t                   vp;
    logic [NT_W-1:0]                nr;
    logic [SIGMA_W-1:0]             sigma2inv;
    jsd_sample_t [NR_MAX-1:0]       y;
  } jsd_yrec_t;

  // VECTOR RECORD, QHY TO DISP
  typedef struct packed {
    logic [JOB_W-1:0]               job;
    logic [NSC_W-1:0]               sc;
    logic [SLOT_W-1:0]              slot;
    logic                           eoj;
    logic                           bad;
    jsd_vparams_t                   vp;
    logic [SIGMA_W-1:0]             sigma2inv;
    logic [EXP_W-1:0]               exponent;
    logic [METRIC_W-1:0]            clip_metric;  // C
    jsd_yval_t [NT_MAX-1:0]         ybar;
  } jsd_vrec_t;

  // R READ, DISP TO HBUF
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              read;  // 0 drops the reference without reading
  } jsd_rreq_t;

  // LOAD BUS, DISP TO ENGINES, TWO LEVELS PER BEAT
  typedef struct packed {
    jsd_rval_t [NT_MAX-1:0] r;  // row of R, columns 0 to 7
    jsd_recip_t             recip;
    jsd_yval_t              ybar;
    logic [QAM_W-1:0]       qam;  // code of this level
  } jsd_level_t;

  typedef struct packed {
    logic [METRIC_W-1:0]            clip_metric;
    logic [NT_W-1:0]                nt;
    logic                           out_hard;
    logic                           unbounded;
    logic [BUDGET_W-1:0]            budget;
    logic                           lookahead;
    logic [NT_MAX-1:0][LEVEL_W-1:0] perm;
    logic [ROB_W-1:0]               tag;
    logic [JOB_W-1:0]               job;
  } jsd_load_hdr_t;

  typedef struct packed {
    logic [ENG_W-1:0]    engine;
    logic [CTX_W-1:0]    ctx;
    logic [1:0]          pair;  // levels 2*pair+1 and 2*pair+2
    logic                first;
    logic                last;
    jsd_load_hdr_t       hdr;  // valid on the first beat
    jsd_level_t [1:0]    level;
  } jsd_load_t;

  // ROB ENTRY ALLOCATION, DISP TO ROB
  typedef struct packed {
    logic [JOB_W-1:0]               job;
    logic [NSC_W-1:0]               sc;
    logic                           eoj;  // entry is the job's end marker
    logic                           bad;
    logic                           killed;  // no search, released with no output
    logic [NT_W-1:0]                nt;
    logic [NT_MAX-1:0][QAM_W-1:0]   qam;  // original stream order
    logic [NT_MAX-1:0][LEVEL_W-1:0] perm;
    logic                           out_hard;
    logic [CLIP_W-1:0]              clip;
    logic [SHIFT_W-1:0]             llr_shift;
    logic [SIGMA_W-1:0]             sigma2inv;
    logic [EXP_W-1:0]               exponent;
    logic                           unbounded;
    logic [BUDGET_W-1:0]            budget;
  } jsd_robmeta_t;

  // RESULT BUS, ENGINE TO ROB
  typedef struct packed {
    logic                no_counter;  // counter-hypothesis metric is MAX
    logic [METRIC_W-1:0] delta;  // counter-hypothesis metric minus the ML metric
  } jsd_lane_t;

  typedef struct packed {
    logic [ROB_W-1:0]                      tag;
    logic [JOB_W-1:0]                      job;
    logic                                  killed;
    logic                                  first;
    logic                                  last;
    logic [2:0]                            beat;  // lanes cover bits 16*beat to 16*beat+15
    logic [METRIC_W-1:0]                   metric;  // ML metric, first beat
    logic [NT_MAX-1:0][1:0][PAM_W-1:0]     xml;  // ML PAM levels per level, [1] in-phase
    jsd_lane_t [LLR_LANES-1:0]             lanes;  // level-major bit order, level 1 first
  } jsd_res_t;

  // OUTPUT CHUNK, ROB TO MOVER
  typedef struct packed {
    logic [JOB_W-1:0]                 job;
    logic                             eoj;  // end marker, no data
    logic                             killed;  // with eoj, the job was killed
    logic                             bad;
    logic                             vec_last;  // last chunk of a vector record
    logic [4:0]                       nbytes;  // 1 to 16, 0 on an end marker
    logic [CHUNK_BYTES-1:0][7:0]      data;  // byte 0 first
  } jsd_chunk_t;

endpackage
