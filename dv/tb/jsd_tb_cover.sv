`timescale 1ns / 1ps
// Functional coverage of the test plan's cover points, sampled at the block's ports.
module jsd_tb_cover
  import jsd_tb_pkg::*;
#(
  parameter int unsigned ENGINES = 12,
  parameter int unsigned ID_W    = 4
) (
  input logic            i_clk,
  input logic            i_rst_n,
  input logic            i_psel,
  input logic            i_penable,
  input logic            i_pwrite,
  input logic [11:0]     i_paddr,
  input logic [31:0]     i_pwdata,
  input logic [3:0]      i_pstrb,
  input logic            i_pready,
  input logic [31:0]     i_prdata,
  input logic            i_pslverr,
  input logic            i_irq,
  input logic            i_arvalid,
  input logic            i_arready,
  input logic [ID_W-1:0] i_arid,
  input logic            i_rvalid,
  input logic            i_rready,
  input logic [ID_W-1:0] i_rid,
  input logic [1:0]      i_rresp,
  input logic            i_rlast,
  input logic            i_awvalid,
  input logic            i_awready,
  input logic            i_bvalid,
  input logic            i_bready,
  input logic [1:0]      i_bresp,
  input logic            i_disp_valid,
  input logic [5:0]      i_disp_job,
  input logic            i_rel_valid
);

  localparam int unsigned CONTEXTS = 4 * ENGINES;
  localparam int unsigned SLOW_READ = 200;  // cycles from address to first beat

  typedef enum logic [1:0] {
    FILL_FEW  = 2'd0,  // below half of the contexts
    FILL_HALF = 2'd1,
    FILL_ALL  = 2'd2   // at least one vector per context
  } fill_e;

  typedef enum logic [2:0] {
    BUDGET_NT        = 3'd0,
    BUDGET_32        = 3'd1,
    BUDGET_1024      = 3'd2,
    BUDGET_UNBOUNDED = 3'd3,
    BUDGET_OTHER     = 3'd4
  } budget_e;

  typedef enum logic [1:0] {
    SIGMA_PER_JOB = 2'd0,
    SIGMA_ZERO    = 2'd1,  // one value per job, and that value is 0
    SIGMA_PER_SC  = 2'd2
  } sigma_e;

  typedef enum logic [2:0] {
    OUTCOME_OK      = 3'd0,
    OUTCOME_ABORTED = 3'd1,
    OUTCOME_BAD     = 3'd2,
    OUTCOME_BUS_ERR = 3'd3,
    OUTCOME_MIXED   = 3'd4   // more than one kill flag, which the specification forbids
  } outcome_e;

  typedef enum logic {
    EVENT_ABORT = 1'b0,
    EVENT_RESET = 1'b1
  } event_e;

  // COVERGROUPS
  covergroup cg_read_issue with function sample(int unsigned outstanding, logic [ID_W-1:0] id);
    cp_outstanding: coverpoint outstanding {
      bins one = {1};
      bins some = {[2:8]};
      bins many = {[9:15]};
      bins sixteen = {16};
    }
    cp_id: coverpoint id {
      bins h = {0};
      bins y = {1};
    }
  endgroup

  covergroup cg_read_latency with function sample(longint unsigned latency);
    cp_latency: coverpoint latency {
      bins quick = {[1:20]};
      bins typical = {[21:SLOW_READ]};
      bins slow = {[SLOW_READ+1:$]};
    }
  endgroup

  covergroup cg_read_beat with function sample(logic [ID_W-1:0] id, logic [1:0] resp,
                                               logic [1:0] switched);
    cp_id: coverpoint id {
      bins h = {0};
      bins y = {1};
    }
    cp_resp: coverpoint resp {
      bins okay = {RESP_OKAY};
      bins slverr = {RESP_SLVERR};
      bins decerr = {RESP_DECERR};
    }
    cp_switch: coverpoint switched {
      bins same_id = {0};
      bins between_bursts = {1};
      bins inside_burst = {2};
    }
    x_id_resp: cross cp_id, cp_resp;
  endgroup

  covergroup cg_write with function sample(int unsigned outstanding);
    cp_outstanding: coverpoint outstanding {
      bins one = {1};
      bins several = {[2:$]};
    }
  endgroup

  covergroup cg_write_resp with function sample(logic [1:0] resp);
    cp_resp: coverpoint resp {
      bins okay = {RESP_OKAY};
      bins slverr = {RESP_SLVERR};
      bins decerr = {RESP_DECERR};
    }
  endgroup

  covergroup cg_inflight with function sample(fill_e fill);
    cp_fill: coverpoint fill {
      bins few = {FILL_FEW};
      bins half = {FILL_HALF};
      bins all_contexts = {FILL_ALL};
    }
  endgroup

  covergroup cg_bound with function sample(int unsigned percent);
    cp_percent: coverpoint percent {
      bins under_half = {[0:49]};
      bins upper = {[50:89]};
      bins near_bound = {[90:100]};
    }
  endgroup

  covergroup cg_job with function sample(int unsigned nt, bit nr_above, bit mixed,
                                         budget_e budget, int unsigned reuse, bit short_group,
                                         sigma_e sigma, bit hard, bit irq_request,
                                         bit lookahead);
    cp_nt: coverpoint nt {
      bins nt[] = {[1:8]};
    }
    cp_nr_above: coverpoint nr_above {
      bins equal = {0};
      bins above = {1};
    }
    cp_mixed: coverpoint mixed {
      bins uniform = {0};
      bins mixed = {1};
    }
    cp_budget: coverpoint budget {
      bins at_nt = {BUDGET_NT};
      bins b32 = {BUDGET_32};
      bins b1024 = {BUDGET_1024};
      bins unbounded = {BUDGET_UNBOUNDED};
      bins other = {BUDGET_OTHER};
    }
    cp_reuse: coverpoint reuse {
      bins one = {1};
      bins four = {4};
      bins other = {[2:3], [5:255]};
    }
    cp_short_group: coverpoint short_group {
      bins whole = {0};
      bins short_last = {1};
    }
    cp_sigma: coverpoint sigma {
      bins per_job = {SIGMA_PER_JOB};
      bins zero = {SIGMA_ZERO};
      bins per_sc = {SIGMA_PER_SC};
    }
    cp_out: coverpoint hard {
      bins llr = {0};
      bins hard = {1};
    }
    cp_irq: coverpoint irq_request {
      bins quiet = {0};
      bins request = {1};
    }
    cp_lookahead: coverpoint lookahead {
      bins plain = {0};
      bins probe = {1};
    }
    x_nt_out: cross cp_nt, cp_out;
    x_lookahead_budget: cross cp_lookahead, cp_budget;
  endgroup

  covergroup cg_stream with function sample(int unsigned qam);
    cp_qam: coverpoint qam {
      bins qam4 = {1};
      bins qam16 = {2};
      bins qam64 = {3};
      bins qam256 = {4};
      bins qam1024 = {5};
      bins qam4096 = {6};
    }
  endgroup

  covergroup cg_status with function sample(outcome_e outcome, bit singular);
    cp_outcome: coverpoint outcome {
      bins ok = {OUTCOME_OK};
      bins aborted = {OUTCOME_ABORTED};
      bins bad_desc = {OUTCOME_BAD};
      bins bus_err = {OUTCOME_BUS_ERR};
    }
    cp_singular: coverpoint singular {
      bins regular = {0};
      bins singular = {1};
    }
  endgroup

  covergroup cg_irq_status with function sample(bit done, bit error, bit singular);
    cp_done: coverpoint done {bins set = {1};}
    cp_error: coverpoint error {bins set = {1};}
    cp_singular: coverpoint singular {bins set = {1};}
  endgroup

  covergroup cg_irq_line with function sample(bit level);
    cp_level: coverpoint level {
      bins low = {0};
      bins high = {1};
    }
  endgroup

  covergroup cg_apb with function sample(bit write, int unsigned waits, bit error);
    cp_write: coverpoint write {
      bins read = {0};
      bins write = {1};
    }
    cp_waits: coverpoint waits {
      bins none = {0};
      bins one = {1};
      bins several = {[2:$]};
    }
    cp_error: coverpoint error {
      bins okay = {0};
      bins slverr = {1};
    }
  endgroup

  covergroup cg_kill with function sample(event_e kind, fill_e fill);
    cp_kind: coverpoint kind {
      bins abort = {EVENT_ABORT};
      bins reset = {EVENT_RESET};
    }
    cp_fill: coverpoint fill {
      bins few = {FILL_FEW};
      bins half = {FILL_HALF};
      bins all_contexts = {FILL_ALL};
    }
    x_kind_fill: cross cp_kind, cp_fill;
  endgroup

  cg_read_issue   read_issue_cg = new();
  cg_read_latency read_latency_cg = new();
  cg_read_beat    read_beat_cg = new();
  cg_write        write_cg = new();
  cg_write_resp   write_resp_cg = new();
  cg_inflight     inflight_cg = new();
  cg_bound        bound_cg = new();
  cg_job          job_cg = new();
  cg_stream       stream_cg = new();
  cg_status       status_cg = new();
  cg_irq_status   irq_status_cg = new();
  cg_irq_line     irq_line_cg = new();
  cg_apb          apb_cg = new();
  cg_kill         kill_cg = new();

  // PORT BOOKKEEPING
  typedef struct {
    longint unsigned cycle;
    int unsigned     entry;
  } dispatch_t;

  longint unsigned cycle;
  int unsigned     reads_open;
  int unsigned     writes_open;
  longint unsigned read_issued[2][$];
  bit              read_presented[2];
  int unsigned     read_beats[2];
  int              last_rid;
  int unsigned     inflight;
  dispatch_t       dispatches[$];
  int unsigned     apb_waits;
  logic [31:0]     ring[64][8];
  logic [6:0]      prod;
  int unsigned     entry_budget[64];
  bit              irq_prev;
  bit              reset_seen;
  int unsigned     aborts_half;  // abort writes with half or more of the contexts full, not all

  function automatic fill_e fill_of(int unsigned count);
    if (count >= CONTEXTS) return FILL_ALL;
    if (2 * count >= CONTEXTS) return FILL_HALF;
    return FILL_FEW;
  endfunction

  function automatic void sample_job(int unsigned entry);
    logic [31:0]  w0, w1, w2, w3;
    int unsigned  nt, nr, budget, nsc, reuse;
    budget_e      budget_kind;
    sigma_e       sigma;
    bit           mixed;
    w0 = ring[entry][0];
    w1 = ring[entry][1];
    w2 = ring[entry][2];
    w3 = ring[entry][3];
    nt = w0[3:0];
    nr = w0[7:4];
    budget = w1[15:0];
    nsc = w2[15:0];
    reuse = w2[23:16];
    entry_budget[entry] = budget;
    if (nt < 1 || nt > 8) return;
    if (budget == 16'hFFFF) budget_kind = BUDGET_UNBOUNDED;
    else if (budget == nt) budget_kind = BUDGET_NT;
    else if (budget == 32) budget_kind = BUDGET_32;
    else if (budget == 1024) budget_kind = BUDGET_1024;
    else budget_kind = BUDGET_OTHER;
    if (w0[9]) sigma = SIGMA_PER_SC;
    else if (w1[31:16] == 0) sigma = SIGMA_ZERO;
    else sigma = SIGMA_PER_JOB;
    mixed = 1'b0;
    for (int unsigned s = 0; s < nt; s++) begin
      if (w3[4*s +: 4] != w3[3:0]) mixed = 1'b1;
      stream_cg.sample(w3[4*s +: 4]);
    end
    job_cg.sample(nt, nr > nt, mixed, budget_kind, reuse, reuse != 0 && nsc % reuse != 0, sigma,
                  w0[8], w0[10], w0[11]);
  endfunction

  // AXI
  always @(posedge i_clk) begin
    bit ar_done;
    bit r_done;
    bit r_burst_end;
    int id;
    cycle++;
    ar_done = i_arvalid && i_arready;
    r_done = i_rvalid && i_rready;
    r_burst_end = r_done && i_rlast;
    if (!i_rst_n) begin
      reads_open = 0;
      writes_open = 0;
      read_issued[0].delete();
      read_issued[1].delete();
      read_presented = '{default: 0};
      read_beats = '{default: 0};
      last_rid = -1;
    end else begin
      if (ar_done) begin
        reads_open = reads_open + 1 - (r_burst_end ? 1 : 0);
        read_issue_cg.sample(reads_open, i_arid);
        if (i_arid <= 1) read_issued[i_arid].push_back(cycle);
      end else if (r_burst_end) begin
        reads_open--;
      end

      if (i_rvalid && i_rid <= 1) begin
        id = int'(i_rid);
        if (!read_presented[id] && read_issued[id].size() != 0) begin
          read_latency_cg.sample(cycle - read_issued[id][0]);
          read_presented[id] = 1'b1;
        end
      end

      if (r_done) begin
        logic [1:0] switched;
        id = int'(i_rid);
        switched = 2'd0;
        if (last_rid >= 0 && id != last_rid)
          switched = (last_rid <= 1 && read_beats[last_rid] != 0) ? 2'd2 : 2'd1;
        read_beat_cg.sample(i_rid, i_rresp, switched);
        last_rid = id;
        if (id <= 1) begin
          read_beats[id]++;
          if (i_rlast) begin
            read_beats[id] = 0;
            read_presented[id] = 1'b0;
            if (read_issued[id].size() != 0) void'(read_issued[id].pop_front());
          end
        end
      end

      if (i_awvalid && i_awready) begin
        writes_open = writes_open + 1 - ((i_bvalid && i_bready) ? 1 : 0);
        write_cg.sample(writes_open);
      end else if (i_bvalid && i_bready) begin
        writes_open--;
      end
      if (i_bvalid && i_bready) write_resp_cg.sample(i_bresp);
    end
  end

  // VECTORS IN FLIGHT AND LATENCY AGAINST THE BOUND
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (!reset_seen) kill_cg.sample(EVENT_RESET, fill_of(inflight));
      reset_seen = 1'b1;
      inflight = 0;
      dispatches.delete();
    end else begin
      reset_seen = 1'b0;
      if (i_disp_valid) begin
        inflight++;
        inflight_cg.sample(fill_of(inflight));
        dispatches.push_back('{cycle: cycle, entry: i_disp_job});
      end
      if (i_rel_valid && dispatches.size() != 0) begin
        dispatch_t   oldest;
        int unsigned budget;
        inflight--;
        oldest = dispatches.pop_front();
        budget = entry_budget[oldest.entry];
        if (budget != 16'hFFFF && budget != 0)
          bound_cg.sample(int'((cycle - oldest.cycle) * 100 / (4 * budget + 64)));
      end
    end
  end

  // APB, DESCRIPTORS AND STATUS
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod = '0;
      apb_waits = 0;
    end else if (i_psel && i_penable) begin
      if (!i_pready) begin
        apb_waits++;
      end else begin
        apb_cg.sample(i_pwrite, apb_waits, i_pslverr);
        apb_waits = 0;

        if (i_pwrite && i_paddr[11] == 1'b1) begin
          for (int unsigned b = 0; b < 4; b++) begin
            if (i_pstrb[b]) ring[i_paddr[10:5]][i_paddr[4:2]][8*b +: 8] = i_pwdata[8*b +: 8];
          end
        end else if (i_pwrite && i_paddr[11:2] == REG_PROD_IDX[11:2] && i_pstrb == 4'hF
                     && !i_pslverr) begin
          while (prod != i_pwdata[6:0]) begin
            sample_job(prod[5:0]);
            prod++;
          end
        end else if (i_pwrite && i_paddr[11:2] == REG_ABORT[11:2] && i_pstrb == 4'hF
                     && i_pwdata[0]) begin
          kill_cg.sample(EVENT_ABORT, fill_of(inflight));
          if (fill_of(inflight) == FILL_HALF) aborts_half++;
        end

        if (!i_pwrite && !i_pslverr && i_prdata[ST_DONE]
            && (i_paddr[11:2] == REG_LAST_STAT[11:2] || i_paddr[11:10] == 2'b01)) begin
          outcome_e outcome;
          case ({i_prdata[ST_BUS_ERR], i_prdata[ST_BAD_DESC], i_prdata[ST_ABORTED]})
            3'b000: outcome = OUTCOME_OK;
            3'b001: outcome = OUTCOME_ABORTED;
            3'b010: outcome = OUTCOME_BAD;
            3'b100: outcome = OUTCOME_BUS_ERR;
            default: outcome = OUTCOME_MIXED;
          endcase
          status_cg.sample(outcome, i_prdata[ST_SINGULAR]);
        end
        if (!i_pwrite && i_paddr[11:2] == REG_IRQ_STATUS[11:2])
          irq_status_cg.sample(i_prdata[0], i_prdata[1], i_prdata[2]);
      end
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && i_irq !== irq_prev) irq_line_cg.sample(i_irq);
    irq_prev = i_irq;
  end

endmodule
