`timescale 1ns / 1ps
// Port check that a killed job starts no transfer once its kill has taken effect.
module jsd_tb_kill_check
  import jsd_tb_pkg::*;
#(
  parameter bit          STREAM     = 1'b0,
  parameter int unsigned ADDR_W     = 40,
  parameter int unsigned ID_W       = 4,
  parameter int unsigned KEEP_W     = 8,
  parameter int unsigned USER_W     = 6,
  parameter int unsigned EFFECT     = 2   // cycles from the kill to its effect
) (
  input logic              i_clk,
  input logic              i_rst_n,

  // APB
  input logic              i_psel,
  input logic              i_penable,
  input logic              i_pwrite,
  input logic [11:0]       i_paddr,
  input logic [31:0]       i_pwdata,
  input logic [3:0]        i_pstrb,
  input logic              i_pready,

  // AXI (mm build)
  input logic              i_arvalid,
  input logic              i_arready,
  input logic [ID_W-1:0]   i_arid,
  input logic [ADDR_W-1:0] i_araddr,
  input logic              i_rvalid,
  input logic              i_rready,
  input logic [ID_W-1:0]   i_rid,
  input logic [1:0]        i_rresp,
  input logic              i_rlast,
  input logic              i_awvalid,
  input logic              i_awready,
  input logic [ADDR_W-1:0] i_awaddr,
  input logic              i_wvalid,
  input logic              i_wready,
  input logic [15:0]       i_wstrb,
  input logic              i_wlast,
  input logic              i_bvalid,
  input logic              i_bready,
  input logic [1:0]        i_bresp,

  // AXI-STREAM OUTPUT (stream build)
  input logic              i_tvalid,
  input logic              i_tready,
  input logic [KEEP_W-1:0] i_tkeep,
  input logic [USER_W-1:0] i_tuser,
  input logic              i_tlast
);

  localparam int unsigned REGION_H = 0;
  localparam int unsigned REGION_Y = 1;
  localparam int unsigned REGION_O = 2;

  longint unsigned cycle;        // number of the current rising edge
  int unsigned     errors;
  int unsigned     aborts;       // ABORT writes seen
  int unsigned     error_kills;  // jobs killed by an error response
  int unsigned     checked;      // transfers of killed jobs presented after the kill took effect
  int unsigned     staged_aborts;  // ABORT writes with an output or write beat waiting

  // State of the handshakes at the edge before
  logic            ar_waiting;
  logic            aw_waiting;
  logic            w_waiting;
  logic            t_waiting;
  longint unsigned beat_since;   // cycle the waiting output or write beat was presented

  // Owners of the bursts in flight, as registry indices (-1 for none)
  int              rd_owner[2][$];  // per read ID, bursts with data still due
  int              w_owner[$];      // write bursts whose data has not completed
  int              b_owner[$];      // write bursts without a response

  // Packet tracking of the stream output, as in the sink
  int              current;
  bit              open;

  function automatic void fail(string what);
    errors++;
    $error("kill: %s", what);
  endfunction

  function automatic bit in_region(int j, int unsigned region, longint unsigned addr);
    longint unsigned lo, len;
    case (region)
      REGION_H: begin lo = jobs().list[j].h_lo; len = jobs().list[j].h_len; end
      REGION_Y: begin lo = jobs().list[j].y_lo; len = jobs().list[j].y_len; end
      default:  begin lo = jobs().list[j].o_lo; len = jobs().list[j].o_len; end
    endcase
    return len != 0 && addr >= lo && addr < lo + len;
  endfunction

  // Rung jobs whose region holds the address, in ring order
  function automatic void owners(int unsigned region, longint unsigned addr, ref int found[$]);
    jsd_tb_jobs all;
    all = jobs();
    found.delete();
    foreach (all.list[j]) begin
      if (!all.list[j].bad && all.list[j].ring_cycle != 0 && in_region(j, region, addr))
        found.push_back(j);
    end
  endfunction

  // Jobs of a shared region (same=) give the error to the first one alive.
  function automatic int first_owner(int unsigned region, longint unsigned addr);
    int found[$];
    owners(region, addr, found);
    foreach (found[i]) if (jobs().list[found[i]].kill_cycle == 0) return found[i];
    return (found.size() != 0) ? found[0] : -1;
  endfunction

  function automatic bit dead(int j);
    return j >= 0 && jobs().list[j].kill_cycle != 0 && cycle > jobs().list[j].kill_cycle + EFFECT;
  endfunction

  // A burst of a shared region is allowed while one of its jobs is alive.
  function automatic void check_burst(string what, int unsigned region, longint unsigned addr);
    int found[$];
    owners(region, addr, found);
    if (found.size() == 0) return;
    foreach (found[i]) if (!dead(found[i])) return;
    checked++;
    fail($sformatf("%s burst 0x%0h of job %0d (entry %0d) started at cycle %0d, %0d cycles after its kill",
                   what, addr, jobs().list[found[0]].seq, jobs().list[found[0]].entry, cycle,
                   cycle - jobs().list[found[0]].kill_cycle));
  endfunction

  // The first cause stays.
  function automatic bit kill(int j);
    jsd_tb_jobs all;
    all = jobs();
    if (j < 0 || all.list[j].kill_cycle != 0) return 1'b0;
    all.list[j].kill_cycle = cycle;
    return 1'b1;
  endfunction

  function automatic void error_kill(int j, string what);
    if (!kill(j)) return;
    error_kills++;
    $display("kill: job %0d (entry %0d) killed by a %s error response at cycle %0d",
             jobs().list[j].seq, jobs().list[j].entry, what, cycle);
  endfunction

  function automatic int later_job(int from, int unsigned entry);
    for (int i = (from < 0) ? 0 : from; i < jobs().list.size(); i++) begin
      if (!jobs().list[i].bad && jobs().list[i].entry == entry) return i;
    end
    return -1;
  endfunction

  function automatic void flush();
    ar_waiting = 1'b0;
    aw_waiting = 1'b0;
    w_waiting  = 1'b0;
    t_waiting  = 1'b0;
    rd_owner[0].delete();
    rd_owner[1].delete();
    w_owner.delete();
    b_owner.delete();
    current = -1;
    open    = 1'b0;
  endfunction

  initial flush();

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      flush();
    end else begin

      // ABORT
      if (i_psel && i_penable && i_pready && i_pwrite && i_paddr[11:2] == REG_ABORT[11:2]
          && i_pstrb == 4'hF && i_pwdata[0]) begin
        jsd_tb_jobs all;
        int unsigned count;
        all   = jobs();
        count = 0;
        aborts++;
        foreach (all.list[j]) if (all.list[j].ring_cycle != 0 && kill(j)) count++;
        $display("kill: ABORT written at cycle %0d, %0d jobs rung before it", cycle, count);
        if (STREAM ? (i_tvalid && !i_tready) : (i_wvalid && !i_wready)) begin
          staged_aborts++;
          $display("kill: %s beat waiting since cycle %0d", STREAM ? "output" : "write",
                   (STREAM ? t_waiting : w_waiting) ? beat_since : cycle);
        end
      end

      if (STREAM) begin
        // OUTPUT BEATS
        if (i_tvalid && !t_waiting) begin
          int j;
          beat_since = cycle;
          j = open ? current : later_job(current + 1, i_tuser);
          if (dead(j)) begin
            checked++;
            if (i_tkeep != '0)
              fail($sformatf("data beat of job %0d (entry %0d) presented at cycle %0d, %0d cycles after its kill",
                             jobs().list[j].seq, jobs().list[j].entry, cycle,
                             cycle - jobs().list[j].kill_cycle));
            else
              $display("kill: null beat of job %0d presented at cycle %0d", jobs().list[j].seq,
                       cycle);
          end
        end
        if (i_tvalid && i_tready) begin
          if (!open) begin
            current = later_job(current + 1, i_tuser);
            open    = current >= 0;
          end
          if (i_tlast) open = 1'b0;
        end
        t_waiting = i_tvalid && !i_tready;

      end else begin
        // READS
        if (i_arvalid && !ar_waiting && i_arid <= 1)
          check_burst("read", (i_arid == 0) ? REGION_H : REGION_Y, longint'(i_araddr));
        if (i_rvalid && i_rready && i_rid <= 1 && rd_owner[i_rid].size() != 0) begin
          if (i_rresp != RESP_OKAY) error_kill(rd_owner[i_rid][0], "read");
          if (i_rlast) void'(rd_owner[i_rid].pop_front());
        end
        if (i_arvalid && i_arready && i_arid <= 1)
          rd_owner[i_arid].push_back(first_owner((i_arid == 0) ? REGION_H : REGION_Y,
                                                 longint'(i_araddr)));
        ar_waiting = i_arvalid && !i_arready;

        // WRITES
        // Write data follows the order of the write addresses, and may come
        // in the cycle its address is accepted.
        if (i_awvalid && !aw_waiting) check_burst("write", REGION_O, longint'(i_awaddr));
        if (i_wvalid && !w_waiting) begin
          int j;
          beat_since = cycle;
          j = (w_owner.size() != 0) ? w_owner[0]
            : i_awvalid ? first_owner(REGION_O, longint'(i_awaddr)) : -1;
          if (dead(j)) checked++;
          if (dead(j) && i_wstrb != '0) begin
            fail($sformatf("write beat with WSTRB 0x%04h of job %0d (entry %0d) presented at cycle %0d, %0d cycles after its kill",
                           i_wstrb, jobs().list[j].seq, jobs().list[j].entry, cycle,
                           cycle - jobs().list[j].kill_cycle));
          end
        end
        if (i_bvalid && i_bready && b_owner.size() != 0) begin
          if (i_bresp != RESP_OKAY) error_kill(b_owner[0], "write");
          void'(b_owner.pop_front());
        end
        if (i_awvalid && i_awready) begin
          w_owner.push_back(first_owner(REGION_O, longint'(i_awaddr)));
          b_owner.push_back(w_owner[$]);
        end
        if (i_wvalid && i_wready && i_wlast && w_owner.size() != 0) void'(w_owner.pop_front());
        aw_waiting = i_awvalid && !i_awready;
        w_waiting  = i_wvalid && !i_wready;
      end
    end
  end

  // A retirement with ABORTED needs an ABORT write seen here, so that the
  // check cannot pass by missing the write.
  function automatic void final_check();
    if (jobs().aborted_seen != 0 && aborts == 0)
      fail($sformatf("%0d jobs retired with ABORTED, but no ABORT write was seen",
                     jobs().aborted_seen));
    $display("kill: %0d ABORT writes (%0d with a beat waiting), %0d jobs killed by error responses, %0d transfers of killed jobs presented after the kill took effect",
             aborts, staged_aborts, error_kills, checked);
  endfunction

endmodule
