`timescale 1ns / 1ps
// Trace port and read-order checker against the registered jobs.
module jsd_tb_trace
  import jsd_tb_pkg::*;
#(
  parameter int unsigned ADDR_W = 40
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_disp_valid,
  input logic [5:0]        i_disp_job,
  input logic [15:0]       i_disp_sc,
  input logic              i_rel_valid,
  input logic [5:0]        i_rel_job,
  input logic [15:0]       i_rel_sc,
  input logic              i_arvalid,
  input logic              i_arready,
  input logic [3:0]        i_arid,
  input logic [ADDR_W-1:0] i_araddr,
  input logic [7:0]        i_arlen
);

  typedef struct {
    int unsigned     job;      // index into the registry
    int unsigned     sc;
    longint unsigned cycle;
    int unsigned     run;      // jobs without vectors just ahead, if queued behind a record
    int unsigned     open_run; // the same, if no record was ahead but the run was still inside
  } vec_t;

  vec_t            inflight[$];
  int              disp_job;     // registry index of the job dispatching now
  int              read_job[2];  // registry index of the job read now, per ID
  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     dispatched;
  int unsigned     released;
  int unsigned     max_inflight;
  longint unsigned max_latency;
  longint unsigned worst_latency[int unsigned];  // per bounded budget
  bit              planted;      // set by the checker's own test, which expects the faults

  // OUTPUT HELD
  // Stretches in which the testbench held the output path below three
  // accepted cycles in four, as first and last cycle. The bound is not
  // promised to a vector whose window up to its bound meets one of them.
  longint unsigned held_first[$];
  longint unsigned held_last[$];
  int unsigned     exempt;           // late vectors whose window met a held stretch
  longint unsigned exempt_worst;     // their largest latency
  int unsigned     checked_after;    // vectors checked against the bound with stretches set
  longint unsigned worst_clear[int unsigned];  // per budget, over the windows without one

  // RUNS OF JOBS WITHOUT VECTORS
  // Bad jobs and jobs killed before any vector leave only end markers, so a
  // run of them puts that many markers between the records of the jobs
  // around it. A first vector dispatched while a vector of an earlier job is
  // still unreleased is queued behind such a run, and is followed here. A run
  // of two puts three markers there, as many as the admission's backlog
  // carries, and longer runs are printed and counted from there on.
  localparam int unsigned RUN_SHOWN = 2;
  int unsigned     queued_firsts;    // first vectors dispatched behind an unreleased vector
  int unsigned     max_run;          // longest run ahead of a queued first vector
  int unsigned     run_firsts;       // queued first vectors behind RUN_SHOWN or more
  int unsigned     run_checked;      // of those, checked against the bound
  longint unsigned worst_run[int unsigned];  // per budget, their worst checked latency

  // RUNS WITH NO VECTOR AHEAD
  // A first vector can also be dispatched once every vector ahead of it has
  // been released, while the end markers of the run are still inside. They
  // are known to be inside while the last output beat of the job before the
  // run has not been taken at the port (out_done), because a job's output
  // and its end marker leave in order. Runs of RUN_LONG or more are counted
  // on their own, because the admission's charge for that many end markers
  // alone is above the bound of a budget-1 vector.
  localparam int unsigned RUN_LONG = 25;
  int unsigned     open_firsts;      // first vectors behind such a run
  int unsigned     max_open_run;     // longest run ahead of one
  int unsigned     open_long;        // behind RUN_LONG or more
  int unsigned     open_long_checked;  // of those, checked against the bound
  int unsigned     max_open_checked; // longest run ahead of one checked against the bound
  longint unsigned worst_open[int unsigned];  // per budget, their worst checked latency
  int unsigned     left_firsts;      // first vectors behind a run of RUN_SHOWN or more that had left
  longint unsigned out_seen;         // cycle the output of the job dispatching now was seen done

  // Latency bound of a bounded budget
  function automatic longint unsigned bound_of(int unsigned budget);
    return 4 * budget + 64;
  endfunction

  function automatic void add_held(longint unsigned first, longint unsigned last);
    held_first.push_back(first);
    held_last.push_back(last);
  endfunction

  function automatic bit meets_held(longint unsigned first, longint unsigned last);
    foreach (held_first[i]) begin
      if (held_first[i] <= last && held_last[i] >= first) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic longint unsigned last_held_before(longint unsigned when);
    longint unsigned last;
    last = 0;
    foreach (held_last[i]) if (held_last[i] < when && held_last[i] > last) last = held_last[i];
    return last;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (planted) $display("trace: planted fault seen: %s", what);
    else $error("trace: %s", what);
  endfunction

  function automatic longint unsigned round_up(longint unsigned len);
    return (len + 15) & ~longint'(15);
  endfunction

  // Next job, at or after index from, that is not bad and has the given entry.
  function automatic int later_job(int from, int unsigned entry);
    for (int i = (from < 0) ? 0 : from; i < jobs().list.size(); i++) begin
      if (!jobs().list[i].bad && jobs().list[i].entry == entry) return i;
    end
    return -1;
  endfunction

  function automatic void on_dispatch(int unsigned entry, int unsigned sc);
    int j;
    vec_t v;
    j = -1;
    if (disp_job >= 0 && jobs().list[disp_job].entry == entry
        && jobs().list[disp_job].disp_count == sc
        && sc < jobs().list[disp_job].nsc) begin
      j = disp_job;
    end else if (sc == 0) begin
      j = later_job(disp_job + 1, entry);
    end
    if (j < 0) begin
      fail($sformatf("dispatch of job %0d subcarrier %0d out of order", entry, sc));
      return;
    end
    v.run      = 0;
    v.open_run = 0;
    if (j != disp_job && disp_job >= 0 && inflight.size() == 0 && j - disp_job - 1 >= RUN_SHOWN) begin
      if (out_seen != 0) begin
        left_firsts++;
        $display("trace: job %0d subcarrier %0d dispatched at cycle %0d with no vector ahead, behind %0d jobs without vectors, %0d cycles after the last output beat of job %0d",
                 entry, sc, cycle, j - disp_job - 1, cycle - out_seen, jobs().list[disp_job].entry);
      end else begin
        v.open_run = j - disp_job - 1;
        open_firsts++;
        if (v.open_run > max_open_run) max_open_run = v.open_run;
        if (v.open_run >= RUN_LONG) open_long++;
        $display("trace: job %0d subcarrier %0d dispatched at cycle %0d with no vector ahead, behind %0d jobs without vectors and the output of job %0d",
                 entry, sc, cycle, v.open_run, jobs().list[disp_job].entry);
      end
    end
    if (j != disp_job && disp_job >= 0 && inflight.size() != 0) begin
      v.run = j - disp_job - 1;
      queued_firsts++;
      if (v.run > max_run) max_run = v.run;
      if (v.run >= RUN_SHOWN) begin
        run_firsts++;
        $display("trace: job %0d subcarrier %0d dispatched at cycle %0d behind %0d unreleased vectors and %0d jobs without vectors",
                 entry, sc, cycle, inflight.size(), v.run);
      end
    end
    if (j != disp_job) out_seen = 0;
    disp_job = j;
    jobs().list[j].disp_count++;
    v.job   = j;
    v.sc    = sc;
    v.cycle = cycle;
    inflight.push_back(v);
    dispatched++;
    if (inflight.size() > max_inflight) max_inflight = inflight.size();
  endfunction

  function automatic void on_release(int unsigned entry, int unsigned sc);
    vec_t            v;
    longint unsigned latency;
    int unsigned     budget;
    if (inflight.size() == 0) begin
      fail($sformatf("release of job %0d subcarrier %0d never dispatched", entry, sc));
      return;
    end
    v = inflight.pop_front();
    if (jobs().list[v.job].entry != entry || v.sc != sc) begin
      fail($sformatf("release of job %0d subcarrier %0d, expected job %0d subcarrier %0d",
                     entry, sc, jobs().list[v.job].entry, v.sc));
      return;
    end
    jobs().list[v.job].rel_count++;
    released++;
    latency = cycle - v.cycle;
    budget  = jobs().list[v.job].budget;
    if (latency > jobs().list[v.job].max_latency) jobs().list[v.job].max_latency = latency;
    if (budget != 16'hFFFF) begin
      if (latency > max_latency) max_latency = latency;
      if (!worst_latency.exists(budget) || latency > worst_latency[budget])
        worst_latency[budget] = latency;
      if (v.run >= RUN_SHOWN && !meets_held(v.cycle, v.cycle + bound_of(budget))) begin
        run_checked++;
        if (!worst_run.exists(budget) || latency > worst_run[budget]) worst_run[budget] = latency;
        $display("trace: job %0d subcarrier %0d, queued behind a run of %0d, left %0d cycles after dispatch, bound %0d",
                 entry, sc, v.run, latency, bound_of(budget));
      end
      if (v.open_run != 0) begin
        if (!meets_held(v.cycle, v.cycle + bound_of(budget))) begin
          if (v.open_run >= RUN_LONG) open_long_checked++;
          if (v.open_run > max_open_checked) max_open_checked = v.open_run;
          if (!worst_open.exists(budget) || latency > worst_open[budget])
            worst_open[budget] = latency;
        end
        $display("trace: job %0d subcarrier %0d, dispatched with a run of %0d still inside, left %0d cycles after dispatch, bound %0d%s",
                 entry, sc, v.open_run, latency, bound_of(budget),
                 meets_held(v.cycle, v.cycle + bound_of(budget)) ? ", held cycles in its window" : "");
      end
      // The bound covers the vectors of jobs that are not killed, so a late
      // release is judged by late_check once the job's status is known.
      if (held_first.size() != 0 && !meets_held(v.cycle, v.cycle + bound_of(budget))) begin
        checked_after++;
        if (!worst_clear.exists(budget) || latency > worst_clear[budget])
          worst_clear[budget] = latency;
      end
      if (latency > bound_of(budget) && meets_held(v.cycle, v.cycle + bound_of(budget))) begin
        exempt++;
        if (latency > exempt_worst) exempt_worst = latency;
      end else if (latency > bound_of(budget)) begin
        if (held_first.size() != 0)
          $display("trace: job %0d subcarrier %0d dispatched at cycle %0d, released at %0d, last held cycle before the dispatch %0d",
                   entry, sc, v.cycle, cycle, last_held_before(v.cycle));
        if (jobs().list[v.job].late == 0) begin
          jobs().list[v.job].late_sc     = sc;
          jobs().list[v.job].late_cycles = latency;
        end
        jobs().list[v.job].late++;
      end
    end
  endfunction

  // Reads of one ID follow the job order, each region from its start in
  // whole beats. A killed job's reads may stop early.
  function automatic void on_read(int unsigned id, longint unsigned addr, int unsigned len);
    int              j;
    longint unsigned lo;
    longint unsigned size;
    longint unsigned done;
    j = read_job[id];
    if (j >= 0) begin
      lo   = (id == 0) ? jobs().list[j].h_lo : jobs().list[j].y_lo;
      size = round_up((id == 0) ? jobs().list[j].h_len : jobs().list[j].y_len);
      done = (id == 0) ? jobs().list[j].h_read : jobs().list[j].y_read;
      if (done < size && addr == lo + done) begin
        if (done + 16 * (len + 1) > size)
          fail($sformatf("read 0x%0h len %0d runs past the region of job %0d", addr, len,
                         jobs().list[j].entry));
        if (id == 0) jobs().list[j].h_read += 16 * (len + 1);
        else jobs().list[j].y_read += 16 * (len + 1);
        return;
      end
    end
    for (int i = j + 1; i < jobs().list.size(); i++) begin
      if (jobs().list[i].bad) continue;
      lo = (id == 0) ? jobs().list[i].h_lo : jobs().list[i].y_lo;
      if (addr == lo) begin
        read_job[id] = i;
        size = round_up((id == 0) ? jobs().list[i].h_len : jobs().list[i].y_len);
        if (16 * (len + 1) > size)
          fail($sformatf("read 0x%0h len %0d runs past the region of job %0d", addr, len,
                         jobs().list[i].entry));
        if (id == 0) jobs().list[i].h_read = 16 * (len + 1);
        else jobs().list[i].y_read = 16 * (len + 1);
        return;
      end
    end
    fail($sformatf("read ID %0d at 0x%0h is outside the order of the job regions", id, addr));
  endfunction

  // Late releases of every job not retired with a kill flag fail, once each.
  function automatic void late_check();
    jsd_tb_jobs all;
    all = jobs();
    foreach (all.list[j]) begin
      if (all.list[j].late != 0 && !all.list[j].killed) begin
        fail($sformatf("job %0d subcarrier %0d left %0d cycles after dispatch, bound %0d",
                       all.list[j].entry, all.list[j].late_sc, all.list[j].late_cycles,
                       bound_of(all.list[j].budget)));
      end
      all.list[j].late = 0;
    end
  endfunction

  function automatic void flush();
    inflight.delete();
    disp_job    = -1;
    out_seen    = 0;
    read_job[0] = -1;
    read_job[1] = -1;
  endfunction

  initial flush();

  final begin
    foreach (worst_latency[budget])
      $display("trace: budget %0d, worst latency %0d cycles, bound %0d", budget,
               worst_latency[budget], bound_of(budget));
    if (held_first.size() != 0)
      $display("trace: %0d held stretches, %0d vectors checked against the bound outside them, %0d late with a held stretch in their window (worst %0d cycles)",
               held_first.size(), checked_after, exempt, exempt_worst);
    foreach (worst_clear[budget])
      $display("trace: budget %0d, worst latency %0d cycles with no held stretch in the window",
               budget, worst_clear[budget]);
    $display("trace: %0d first vectors queued behind an earlier job, longest run of jobs without vectors ahead of one %0d, %0d behind runs of %0d or more, %0d of them checked against the bound",
             queued_firsts, max_run, run_firsts, RUN_SHOWN, run_checked);
    foreach (worst_run[budget])
      $display("trace: budget %0d, worst latency %0d cycles behind runs of %0d or more", budget,
               worst_run[budget], RUN_SHOWN);
    $display("trace: %0d first vectors with no vector ahead behind a run of %0d or more still inside, longest run %0d, %0d behind runs of %0d or more, %0d of them checked against the bound, longest checked run %0d, %0d behind a run that had left",
             open_firsts, RUN_SHOWN, max_open_run, open_long, RUN_LONG, open_long_checked,
             max_open_checked, left_firsts);
    foreach (worst_open[budget])
      $display("trace: budget %0d, worst latency %0d cycles behind a run still inside", budget,
               worst_open[budget]);
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush();
    end else begin
      if (i_disp_valid) on_dispatch(i_disp_job, i_disp_sc);
      if (i_rel_valid) on_release(i_rel_job, i_rel_sc);
      if (disp_job >= 0 && out_seen == 0 && jobs().list[disp_job].out_done) out_seen = cycle;
      if (i_arvalid && i_arready && i_arid <= 1) on_read(i_arid, longint'(i_araddr), i_arlen);
    end
    cycle++;
  end

endmodule
