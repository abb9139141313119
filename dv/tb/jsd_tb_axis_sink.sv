`timescale 1ns / 1ps
// AXI-Stream sink with random ready-low cycles that checks every beat against the model.
module jsd_tb_axis_sink
  import jsd_tb_pkg::*;
#(
  parameter int unsigned DATA_W = 64,
  parameter int unsigned USER_W = 6
) (
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  logic                i_tvalid,
  output logic                o_tready,
  input  logic [DATA_W-1:0]   i_tdata,
  input  logic [DATA_W/8-1:0] i_tkeep,
  input  logic [USER_W-1:0]   i_tuser,
  input  logic                i_tlast
);

  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned SHOWN  = 8;   // mismatches printed in full

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
  } beat_t;

  typedef struct {
    int unsigned got;      // data beats taken
    bit          ended;    // a tlast beat was taken
    bit          closed;   // ended by a null beat
  } packet_t;

  // SETTINGS
  int unsigned ready_low_pct = 25;

  // STALL STRETCHES
  // tready is low in the first stall_length cycles of each of stall_count
  // periods from stall_first.
  longint unsigned stall_first;
  int unsigned     stall_period;
  int unsigned     stall_length;
  int unsigned     stall_count;
  longint unsigned held_cycles;

  beat_t           expected[int unsigned][$];  // by job sequence number
  packet_t         packets[int unsigned];
  int              current;     // registry index of the job whose packet was last seen
  bit              open;        // that packet has started and not ended
  logic [31:0]     rnd;
  bit              seeded;          // set by the first reseed
  longint unsigned cycle;
  bit              in_reset;
  logic            rst_prev_n = 1'b1;  // no reset seen before the first edge
  int unsigned     errors;
  int unsigned     mismatches;
  int unsigned     rule_fails[string];   // failed assertions by rule
  bit              planted;     // set by the component test, which expects the faults

  // STATISTICS
  longint unsigned beats;
  longint unsigned stalls;          // cycles with a beat offered and tready low
  int unsigned     null_closes;
  int unsigned     reset_out_busy;  // resets that cut an open packet

  function automatic void fail(string what);
    errors++;
    if (planted) $display("sink: planted fault seen: %s", what);
    else $error("sink: %s", what);
  endfunction

  function automatic bit held(longint unsigned now);
    if (stall_period == 0 || now < stall_first) return 1'b0;
    if ((now - stall_first) / stall_period >= stall_count) return 1'b0;
    return ((now - stall_first) % stall_period) < stall_length;
  endfunction

  function automatic void set_stall(longint unsigned first, int unsigned period,
                                    int unsigned length, int unsigned count);
    stall_first  = first;
    stall_period = period;
    stall_length = length;
    stall_count  = count;
  endfunction

  function automatic void reseed(int unsigned seed);
    rnd = seed_mix(seed, 12);
    seeded = 1'b1;
  endfunction

  function automatic void expect_beat(int unsigned seq, logic [DATA_W-1:0] data,
                                      logic [KEEP_W-1:0] keep, logic last);
    beat_t b;
    b.data = data;
    b.keep = keep;
    b.last = last;
    expected[seq].push_back(b);
    if (!packets.exists(seq)) packets[seq] = '{default: 0};
  endfunction

  // One low cycle in each aligned block of four at the default 25%, so the
  // output path accepts three beats in four, the rate behind the latency bound.
  function automatic bit ready_low(longint unsigned now);
    if (ready_low_pct == 0) return 1'b0;
    if (ready_low_pct == 25) begin
      if (now % 4 == 0) rnd = xorshift(rnd);
      return (now % 4) == longint'(rnd[1:0]);
    end
    rnd = xorshift(rnd);
    return (rnd % 100) < ready_low_pct;
  endfunction

  function automatic logic [DATA_W-1:0] lanes(logic [KEEP_W-1:0] keep);
    logic [DATA_W-1:0] mask;
    for (int i = 0; i < KEEP_W; i++) mask[8*i +: 8] = {8{keep[i]}};
    return mask;
  endfunction

  function automatic int later_job(int from, int unsigned entry);
    for (int i = (from < 0) ? 0 : from; i < jobs().list.size(); i++) begin
      if (!jobs().list[i].bad && jobs().list[i].entry == entry) return i;
    end
    return -1;
  endfunction

  // SCOREBOARD
  function automatic void take(logic [DATA_W-1:0] data, logic [KEEP_W-1:0] keep,
                               logic [USER_W-1:0] user, logic last);
    int          j;
    int unsigned seq;
    int unsigned k;
    beat_t       e;
    beats++;
    if (open) begin
      j = current;
      if (user != jobs().list[j].entry) begin
        fail($sformatf("beat with tuser %0d inside the open packet of job %0d (entry %0d)",
                       user, jobs().list[j].seq, jobs().list[j].entry));
        return;
      end
    end else begin
      j = later_job(current + 1, user);
      if (j < 0) begin
        fail($sformatf("beat with tuser %0d belongs to no later job", user));
        return;
      end
      current = j;
      open    = 1'b1;
    end
    seq = jobs().list[j].seq;
    k   = packets[seq].got;

    if (keep == '0 && last) begin
      if (k == 0) fail($sformatf("job %0d sent a null beat as its whole packet", seq));
      packets[seq].closed = 1'b1;
      packets[seq].ended  = 1'b1;
      jobs().list[j].out_done = 1'b1;
      open = 1'b0;
      null_closes++;
      return;
    end

    if (k >= expected[seq].size()) begin
      fail($sformatf("job %0d beat %0d is past the end of its %0d-beat packet", seq, k,
                     expected[seq].size()));
    end else begin
      e = expected[seq][k];
      if (keep !== e.keep || last !== e.last || ((data ^ e.data) & lanes(keep)) != '0) begin
        if (mismatches < SHOWN)
          $display("sink: job %0d (entry %0d) beat %0d: tdata %h tkeep %h tlast %0b, expected %h %h %0b",
                   seq, user, k, data, keep, last, e.data, e.keep, e.last);
        mismatches++;
        fail($sformatf("job %0d beat %0d differs from the model", seq, k));
      end
    end
    packets[seq].got++;
    if (last) begin
      packets[seq].ended = 1'b1;
      jobs().list[j].out_done = 1'b1;
      open = 1'b0;
    end
  endfunction

  // Called once the job's status word is known. A killed job may have sent
  // nothing, a prefix closed by a null beat, or its whole packet. A killed
  // packet still open here is allowed to close later and is checked at the end.
  function automatic void check_job(int j, logic [31:0] status);
    int unsigned seq;
    bit          killed;
    packet_t     p;
    int unsigned size;
    seq    = jobs().list[j].seq;
    killed = (status & ST_KILL_MASK) != 0;
    p      = packets.exists(seq) ? packets[seq] : '{default: 0};
    size   = expected.exists(seq) ? expected[seq].size() : 0;
    if (jobs().list[j].bad) begin
      if (p.got != 0 || p.closed) fail($sformatf("bad job %0d sent output", seq));
    end else if (!killed) begin
      if (!p.ended || p.closed || p.got != size)
        fail($sformatf("job %0d sent %0d of %0d beats%s%s", seq, p.got, size,
                       p.ended ? "" : " without tlast", p.closed ? " and a null close" : ""));
    end else if (p.ended && !p.closed && p.got != size) begin
      fail($sformatf("killed job %0d ended its packet after %0d of %0d beats without a null beat",
                     seq, p.got, size));
    end
  endfunction

  function automatic void final_check();
    if (open)
      fail($sformatf("packet of job %0d left open", jobs().list[current].seq));
  endfunction

  initial begin
    current  = -1;
    o_tready = 1'b0;
    // The test's seed line may run first at time 0.
    if (!seeded) reseed(1);
  end

  // TAKE
  // tready is held high in reset and in the first cycle after it, where no
  // beat may be offered.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (!in_reset && open) reset_out_busy++;
      in_reset = 1'b1;
      current  = -1;
      open     = 1'b0;
      o_tready <= 1'b1;
    end else begin
      in_reset = 1'b0;
      if (i_tvalid && o_tready) take(i_tdata, i_tkeep, i_tuser, i_tlast);
      else if (i_tvalid) stalls++;
      o_tready <= !ready_low(cycle + 1) && !held(cycle + 1);
      if (held(cycle + 1)) held_cycles++;
    end
    cycle++;
  end

  // ASSERTIONS
  always @(posedge i_clk) rst_prev_n <= i_rst_n;

  a_valid_in_reset: assert property (@(posedge i_clk) !i_rst_n && !rst_prev_n |-> !i_tvalid)
    else begin
      rule_fails["reset"]++;
      fail("tvalid high in reset");
    end
  a_known: assert property (@(posedge i_clk) i_rst_n && rst_prev_n
                            |-> !$isunknown(i_tvalid) && !(i_tvalid && $isunknown({i_tkeep, i_tuser, i_tlast})))
    else begin
      rule_fails["known"]++;
      fail("tvalid, tkeep, tuser or tlast unknown");
    end
  a_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                           i_tvalid && !o_tready |=> i_tvalid && $stable({i_tdata, i_tkeep, i_tuser, i_tlast}))
    else begin
      rule_fails["hold"]++;
      fail("beat dropped or changed before tready");
    end
  a_keep_low: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                               i_tvalid |-> ((i_tkeep & (i_tkeep + 1'b1)) == '0))
    else begin
      rule_fails["keep"]++;
      fail($sformatf("tkeep %b does not mark the lowest bytes", i_tkeep));
    end
  a_null_last: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                i_tvalid && i_tkeep == '0 |-> i_tlast)
    else begin
      rule_fails["null"]++;
      fail("null beat without tlast");
    end

endmodule
