`timescale 1ns / 1ps
// Behavioral AXI4 memory slave with random latency, backpressure and error ranges.
module jsd_tb_axi_mem
  import jsd_tb_pkg::*;
#(
  parameter int unsigned ADDR_W = 40,
  parameter int unsigned ID_W   = 4
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  // READ
  input  logic              i_arvalid,
  output logic              o_arready,
  input  logic [ID_W-1:0]   i_arid,
  input  logic [ADDR_W-1:0] i_araddr,
  input  logic [7:0]        i_arlen,
  output logic              o_rvalid,
  input  logic              i_rready,
  output logic [ID_W-1:0]   o_rid,
  output logic [127:0]      o_rdata,
  output logic [1:0]        o_rresp,
  output logic              o_rlast,

  // WRITE
  input  logic              i_awvalid,
  output logic              o_awready,
  input  logic [ID_W-1:0]   i_awid,
  input  logic [ADDR_W-1:0] i_awaddr,
  input  logic [7:0]        i_awlen,
  input  logic              i_wvalid,
  output logic              o_wready,
  input  logic [127:0]      i_wdata,
  input  logic [15:0]       i_wstrb,
  input  logic              i_wlast,
  output logic              o_bvalid,
  input  logic              i_bready,
  output logic [ID_W-1:0]   o_bid,
  output logic [1:0]        o_bresp
);

  typedef struct {
    int unsigned     serial;
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned due;
  } rd_burst_t;

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    logic [1:0]      resp;
  } wr_burst_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    longint unsigned due;
  } wr_resp_t;

  // SETTINGS
  int unsigned ready_low_pct = 25;   // ready-low share of every random ready
  int unsigned lat_min       = 1;    // shortest read latency
  int unsigned lat_max       = 200;  // most read latencies fall below this
  int unsigned lat_long_pct  = 10;   // share of reads slower than lat_max
  int unsigned b_latency     = 0;    // fixed cycles to a write response, 0 for 1 to 16 at random

  // STALL STRETCHES
  // The first stall_length cycles of each of stall_count periods from
  // stall_first hold the write side: bit 0 of stall_mask keeps awready and
  // wready low, bit 1 keeps a due write response back, and bit 2 keeps
  // wready alone low, so that write beats wait with their address taken.
  longint unsigned stall_first;
  int unsigned     stall_period;
  int unsigned     stall_length;
  int unsigned     stall_count;
  logic [2:0]      stall_mask;
  longint unsigned held_w_cycles;
  longint unsigned held_b_cycles;

  rd_burst_t   rd_q[$];
  wr_burst_t   aw_q[$];
  wr_resp_t    b_q[$];
  longint unsigned cycle;
  int unsigned serial_next;
  int unsigned r_serial;
  logic [31:0] rnd[6];             // random streams, one per channel
  bit          seeded;             // set by the first reseed

  localparam int unsigned RND_AR  = 0;
  localparam int unsigned RND_R   = 1;
  localparam int unsigned RND_AW  = 2;
  localparam int unsigned RND_W   = 3;
  localparam int unsigned RND_B   = 4;
  localparam int unsigned RND_LAT = 5;
  int unsigned out_rd, out_wr;

  // STATISTICS
  int unsigned max_out_rd;
  int unsigned max_out_wr;
  int unsigned rd_beats;
  int unsigned wr_beats;
  int unsigned rd_id_switches;
  int unsigned rd_long_latency;
  int unsigned rd_err_beats;
  int unsigned wr_err_bursts;
  logic [ID_W-1:0] last_rid;

  function automatic logic [31:0] draw(int unsigned stream);
    rnd[stream] = xorshift(rnd[stream]);
    return rnd[stream];
  endfunction

  function automatic bit draw_low(int unsigned stream);
    return (draw(stream) % 100) < ready_low_pct;
  endfunction

  // Write-side readies use one low cycle in each aligned block of four, so the
  // output path still accepts three beats in four as the latency bound assumes.
  function automatic bit block_low(int unsigned stream, longint unsigned now);
    if (ready_low_pct == 0) return 1'b0;
    if (now % 4 == 0) void'(draw(stream));
    return (now % 4) == longint'(rnd[stream][1:0]);
  endfunction

  // The spread is drawn even for a fixed latency, so earlier seeds keep their traffic.
  function automatic longint unsigned draw_latency();
    logic [31:0] spread;
    if ((draw(RND_LAT) % 100) < lat_long_pct) begin
      rd_long_latency++;
      return lat_max + 1 + (draw(RND_LAT) % 120);
    end
    spread = draw(RND_LAT);
    if (lat_min >= lat_max) return lat_max;
    return lat_min + (spread % (lat_max - lat_min + 1));
  endfunction

  function automatic bit held(longint unsigned now, int unsigned channel);
    if (!stall_mask[channel] || stall_period == 0 || now < stall_first) return 1'b0;
    if ((now - stall_first) / stall_period >= stall_count) return 1'b0;
    return ((now - stall_first) % stall_period) < stall_length;
  endfunction

  function automatic void set_stall(longint unsigned first, int unsigned period,
                                    int unsigned length, int unsigned count, logic [2:0] mask);
    stall_first  = first;
    stall_period = period;
    stall_length = length;
    stall_count  = count;
    stall_mask   = mask;
  endfunction

  function automatic void reseed(int unsigned seed);
    for (int i = 0; i < 6; i++) rnd[i] = seed_mix(seed, i + 1);
    seeded = 1'b1;
  endfunction

  // The test's seed line also runs at time 0, so the default seed must not
  // overwrite it when the simulator starts this block second.
  initial if (!seeded) reseed(1);

  // WRITE DUMP
  // With +dump=FILE every committed write beat is logged as address, strobes
  // and data, for checks that compare the output against other references.
  int dump_fd;

  initial begin
    string dump_path;
    dump_fd = 0;
    if ($value$plusargs("dump=%s", dump_path)) begin
      dump_fd = $fopen(dump_path, "w");
      if (dump_fd == 0) $fatal(1, "axi_mem: cannot open %s", dump_path);
    end
  end

  function automatic int find_serial(int unsigned serial);
    foreach (rd_q[i]) if (rd_q[i].serial == serial) return i;
    return -1;
  endfunction

  // Pick a burst to send a beat from. Only the oldest burst of each ID may
  // send, and any ready ID may interleave with another at a beat boundary.
  function automatic int pick_read();
    int          cand[$];
    bit [15:0]   seen;
    seen = '0;
    foreach (rd_q[i]) begin
      if (!seen[rd_q[i].id]) begin
        seen[rd_q[i].id] = 1'b1;
        if (rd_q[i].due <= cycle) cand.push_back(i);
      end
    end
    if (cand.size() == 0) return -1;
    return cand[draw(RND_R) % cand.size()];
  endfunction

  // MAIN
  always @(posedge i_clk) begin
    int idx;
    if (!i_rst_n) begin
      rd_q.delete();
      aw_q.delete();
      b_q.delete();
      o_arready <= 1'b0;
      o_rvalid  <= 1'b0;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_bvalid  <= 1'b0;
      o_rid     <= '0;
      o_rdata   <= '0;
      o_rresp   <= '0;
      o_rlast   <= 1'b0;
      o_bid     <= '0;
      o_bresp   <= '0;
      out_rd = 0;
      out_wr = 0;
      cycle++;
    end else begin

      // AR
      if (i_arvalid && o_arready) begin
        rd_burst_t b;
        b.serial = serial_next++;
        b.id     = i_arid;
        b.addr   = longint'(i_araddr);
        b.len    = i_arlen;
        b.beat   = 0;
        b.due    = cycle + draw_latency();
        rd_q.push_back(b);
        out_rd++;
        if (out_rd > max_out_rd) max_out_rd = out_rd;
      end
      o_arready <= !draw_low(RND_AR);

      // R
      if (o_rvalid && i_rready) begin
        idx = find_serial(r_serial);
        rd_beats++;
        if (o_rresp != RESP_OKAY) rd_err_beats++;
        if (rd_q[idx].beat == rd_q[idx].len) begin
          rd_q.delete(idx);
          out_rd--;
        end else begin
          rd_q[idx].beat++;
        end
      end
      if (!o_rvalid || i_rready) begin
        idx = -1;
        if (!draw_low(RND_R)) idx = pick_read();
        if (idx >= 0) begin
          longint unsigned beat_addr;
          beat_addr = rd_q[idx].addr + 16 * rd_q[idx].beat;
          if (rd_beats > 0 && rd_q[idx].id != last_rid) rd_id_switches++;
          last_rid  = rd_q[idx].id;
          r_serial  = rd_q[idx].serial;
          o_rvalid <= 1'b1;
          o_rid    <= rd_q[idx].id;
          o_rdata  <= mem().read_beat(beat_addr);
          o_rresp  <= mem().read_resp(beat_addr);
          o_rlast  <= (rd_q[idx].beat == rd_q[idx].len);
        end else begin
          o_rvalid <= 1'b0;
        end
      end

      // AW
      if (i_awvalid && o_awready) begin
        wr_burst_t w;
        w.id   = i_awid;
        w.addr = longint'(i_awaddr);
        w.len  = i_awlen;
        w.beat = 0;
        w.resp = RESP_OKAY;
        aw_q.push_back(w);
        out_wr++;
        if (out_wr > max_out_wr) max_out_wr = out_wr;
      end
      o_awready <= !block_low(RND_AW, cycle + 1) && !held(cycle + 1, 0);

      // W
      if (i_wvalid && o_wready) begin
        wr_beats++;
        if (aw_q.size() == 0) begin
          $error("write beat without a write address");
        end else begin
          longint unsigned beat_addr;
          logic [1:0] resp;
          beat_addr = aw_q[0].addr + 16 * aw_q[0].beat;
          resp = mem().write_resp(beat_addr);
          if (aw_q[0].resp == RESP_OKAY) aw_q[0].resp = resp;
          mem().write_beat(beat_addr, i_wdata, i_wstrb);
          jobs().note_write(beat_addr);
          if (dump_fd != 0 && resp == RESP_OKAY && i_wstrb != '0) begin
            $fdisplay(dump_fd, "%0h %04h %032h", beat_addr, i_wstrb, i_wdata);
            $fflush(dump_fd);
          end
          if (aw_q[0].beat == aw_q[0].len) begin
            wr_resp_t r;
            r.id   = aw_q[0].id;
            r.resp = aw_q[0].resp;
            r.due  = cycle + 1 + (draw(RND_B) % 16);
            if (b_latency != 0) r.due = cycle + b_latency;
            if (r.resp != RESP_OKAY) wr_err_bursts++;
            b_q.push_back(r);
            void'(aw_q.pop_front());
          end else begin
            aw_q[0].beat++;
          end
        end
      end
      o_wready <= !block_low(RND_W, cycle + 1) && !held(cycle + 1, 0) && !held(cycle + 1, 2);
      if (held(cycle + 1, 0) || held(cycle + 1, 2)) held_w_cycles++;

      // B
      if (held(cycle + 1, 1)) held_b_cycles++;
      if (o_bvalid && i_bready) begin
        void'(b_q.pop_front());
        out_wr--;
      end
      if (!o_bvalid || i_bready) begin
        if (b_q.size() > 0 && b_q[0].due <= cycle && !draw_low(RND_B) && !held(cycle + 1, 1)) begin
          o_bvalid <= 1'b1;
          o_bid    <= b_q[0].id;
          o_bresp  <= b_q[0].resp;
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      cycle++;
    end
  end

endmodule
