`timescale 1ns / 1ps
// Component test of the AXI memory and protocol checker under a random master.
module jsd_tb_axi_test;

  import jsd_tb_pkg::*;

  localparam int unsigned ADDR_W    = 40;
  localparam int unsigned ID_W      = 4;
  localparam int unsigned N_READS   = 400;
  localparam int unsigned N_WRITES  = 200;
  localparam longint unsigned RD_BASE = 40'h12_3400_0000;
  localparam longint unsigned WR_BASE = 40'h00_8000_0000;
  localparam longint unsigned SPAN    = 64'h4000;
  localparam longint unsigned RD_ERR_LO = RD_BASE + 64'h1000;
  localparam longint unsigned WR_ERR_LO = WR_BASE + 64'h2000;

  logic i_clk;
  logic rst_n;

  logic              arvalid;
  logic              arready;
  logic [ID_W-1:0]   arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0]        arlen;
  logic              rvalid;
  logic              rready;
  logic [ID_W-1:0]   rid;
  logic [127:0]      rdata;
  logic [1:0]        rresp;
  logic              rlast;
  logic              awvalid;
  logic              awready;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0]        awlen;
  logic              wvalid;
  logic              wready;
  logic [127:0]      wdata;
  logic [15:0]       wstrb;
  logic              wlast;
  logic              bvalid;
  logic              bready;
  logic [ID_W-1:0]   bid;
  logic [1:0]        bresp;

  initial i_clk = 1'b0;
  always #1.389 i_clk = ~i_clk;

  jsd_tb_axi_mem #(
    .ADDR_W (ADDR_W),
    .ID_W   (ID_W)
  ) u_mem (
    .i_clk     (i_clk),
    .i_rst_n   (rst_n),
    .i_arvalid (arvalid),
    .o_arready (arready),
    .i_arid    (arid),
    .i_araddr  (araddr),
    .i_arlen   (arlen),
    .o_rvalid  (rvalid),
    .i_rready  (rready),
    .o_rid     (rid),
    .o_rdata   (rdata),
    .o_rresp   (rresp),
    .o_rlast   (rlast),
    .i_awvalid (awvalid),
    .o_awready (awready),
    .i_awid    (4'd2),
    .i_awaddr  (awaddr),
    .i_awlen   (awlen),
    .i_wvalid  (wvalid),
    .o_wready  (wready),
    .i_wdata   (wdata),
    .i_wstrb   (wstrb),
    .i_wlast   (wlast),
    .o_bvalid  (bvalid),
    .i_bready  (bready),
    .o_bid     (bid),
    .o_bresp   (bresp)
  );

  jsd_tb_axi_check #(
    .ADDR_W (ADDR_W),
    .ID_W   (ID_W)
  ) u_check (
    .i_clk     (i_clk),
    .i_rst_n   (rst_n),
    .i_arvalid (arvalid),
    .i_arready (arready),
    .i_arid    (arid),
    .i_araddr  (araddr),
    .i_arlen   (arlen),
    .i_arsize  (3'd4),
    .i_arburst (2'd1),
    .i_arcache (4'b0011),
    .i_arprot  (3'b000),
    .i_rvalid  (rvalid),
    .i_rready  (rready),
    .i_rid     (rid),
    .i_rlast   (rlast),
    .i_awvalid (awvalid),
    .i_awready (awready),
    .i_awid    (4'd2),
    .i_awaddr  (awaddr),
    .i_awlen   (awlen),
    .i_awsize  (3'd4),
    .i_awburst (2'd1),
    .i_awcache (4'b0011),
    .i_awprot  (3'b000),
    .i_wvalid  (wvalid),
    .i_wready  (wready),
    .i_wdata   (wdata),
    .i_wstrb   (wstrb),
    .i_wlast   (wlast),
    .i_bvalid  (bvalid),
    .i_bready  (bready)
  );

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
  } burst_t;

  burst_t          rd_exp[2][$];
  burst_t          wr_pending[$];   // addressed, data not complete
  logic [7:0]      ref_bytes[longint unsigned];
  int unsigned     reads_issued;
  int unsigned     reads_done;
  int unsigned     writes_issued;
  int unsigned     writes_done;
  int unsigned     out_rd;
  int unsigned     errors;
  int unsigned     interleaved;    // beats of one ID inside a burst of the other
  logic [31:0]     rnd;
  int              open_id;

  function automatic logic [31:0] pattern(longint unsigned addr);
    return 32'(addr * 32'h9E37_79B1) ^ 32'(addr >> 32) ^ 32'hC0DE_0000;
  endfunction

  function automatic logic [127:0] pattern_beat(longint unsigned addr);
    logic [127:0] beat;
    for (int i = 0; i < 4; i++) beat[32*i +: 32] = pattern(addr + 4 * longint'(i));
    return beat;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("axi test: %s", what);
  endfunction

  function automatic logic [31:0] next_rnd();
    rnd = xorshift(rnd);
    return rnd;
  endfunction

  // Random burst inside one span, cut at the 4 KB boundary.
  function automatic void draw_burst(longint unsigned base, output longint unsigned addr,
                                     output int unsigned len);
    longint unsigned room;
    addr = base + ((longint'(next_rnd()) % SPAN) & ~longint'(15));
    len  = next_rnd() % 16;
    room = (4096 - (addr & 4095)) / 16;
    if (len + 1 > room) len = room - 1;
  endfunction

  // MASTER
  always @(posedge i_clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      rready  <= 1'b0;
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      bready  <= 1'b0;
      open_id  = -1;
    end else begin

      // AR
      if (arvalid && arready) begin
        burst_t b;
        b.addr = araddr;
        b.len  = arlen;
        b.beat = 0;
        rd_exp[arid].push_back(b);
        reads_issued++;
        out_rd++;
      end
      if (!arvalid || arready) begin
        longint unsigned addr;
        int unsigned len;
        if (reads_issued < N_READS && out_rd < 16
            && next_rnd() % 4 != 0) begin
          draw_burst(RD_BASE, addr, len);
          arvalid <= 1'b1;
          arid    <= ID_W'(next_rnd() % 2);
          araddr  <= ADDR_W'(addr);
          arlen   <= 8'(len);
        end else begin
          arvalid <= 1'b0;
        end
      end

      // R
      if (rvalid && rready) begin
        if (rd_exp[rid].size() == 0) begin
          fail($sformatf("read data for ID %0d with no burst", rid));
        end else begin
          longint unsigned beat_addr;
          logic [1:0] want_resp;
          beat_addr = rd_exp[rid][0].addr + 16 * rd_exp[rid][0].beat;
          want_resp = (beat_addr >= RD_ERR_LO && beat_addr < RD_ERR_LO + 64) ? RESP_SLVERR
                                                                               : RESP_OKAY;
          if (rdata !== pattern_beat(beat_addr))
            fail($sformatf("read 0x%0h gave %h", beat_addr, rdata));
          if (rresp !== want_resp) fail($sformatf("read 0x%0h resp %0d", beat_addr, rresp));
          if (rlast !== (rd_exp[rid][0].beat == rd_exp[rid][0].len))
            fail($sformatf("rlast %0b on beat %0d", rlast, rd_exp[rid][0].beat));
          if (open_id >= 0 && open_id != int'(rid)) interleaved++;
          if (rd_exp[rid][0].beat == rd_exp[rid][0].len) begin
            void'(rd_exp[rid].pop_front());
            reads_done++;
            out_rd--;
            if (open_id == int'(rid)) open_id = -1;
          end else begin
            rd_exp[rid][0].beat++;
            if (open_id < 0) open_id = rid;
          end
        end
      end
      rready <= (next_rnd() % 4 != 0);

      // AW
      if (awvalid && awready) begin
        burst_t b;
        b.addr = awaddr;
        b.len  = awlen;
        b.beat = 0;
        wr_pending.push_back(b);
        writes_issued++;
      end
      if (!awvalid || awready) begin
        longint unsigned addr;
        int unsigned len;
        if (writes_issued < N_WRITES
            && writes_issued + 1 - writes_done < 16 && next_rnd() % 3 == 0) begin
          draw_burst(WR_BASE, addr, len);
          awvalid <= 1'b1;
          awaddr  <= ADDR_W'(addr);
          awlen   <= 8'(len);
        end else begin
          awvalid <= 1'b0;
        end
      end

      // W
      if (wvalid && wready) begin
        longint unsigned beat_addr;
        beat_addr = wr_pending[0].addr + 16 * wr_pending[0].beat;
        if (!(beat_addr >= WR_ERR_LO && beat_addr < WR_ERR_LO + 256)) begin
          for (int i = 0; i < 16; i++) if (wstrb[i]) ref_bytes[beat_addr + longint'(i)] = wdata[8*i +: 8];
        end
        if (wr_pending[0].beat == wr_pending[0].len) void'(wr_pending.pop_front());
        else wr_pending[0].beat++;
      end
      if (!wvalid || wready) begin
        if (wr_pending.size() > 0 && next_rnd() % 4 != 0) begin
          wvalid <= 1'b1;
          wdata  <= {next_rnd(), next_rnd(), next_rnd(), next_rnd()};
          wstrb  <= 16'(next_rnd());
          wlast  <= (wr_pending[0].beat == wr_pending[0].len);
        end else begin
          wvalid <= 1'b0;
        end
      end

      // B
      if (bvalid && bready) begin
        writes_done++;
        if (bid !== 4'd2) fail($sformatf("bid %0d", bid));
      end
      bready <= (next_rnd() % 4 != 0);
    end
  end

  initial begin
    jsd_tb_mem memory;
    rst_n = 1'b0;
    rnd   = seed_mix(7, 100);
    u_mem.reseed(7);

    // MEMORY IMAGE
    for (longint unsigned a = RD_BASE; a < RD_BASE + SPAN; a += 4) mem().load_word(a, pattern(a));
    begin
      range_t r;
      r.lo = WR_BASE;
      r.hi = WR_BASE + SPAN + 4096;
      r.resp = RESP_OKAY;
      mem().out_region.push_back(r);
      r.lo = RD_ERR_LO;
      r.hi = RD_ERR_LO + 64;
      r.resp = RESP_SLVERR;
      mem().rd_err.push_back(r);
      r.lo = WR_ERR_LO;
      r.hi = WR_ERR_LO + 256;
      r.resp = RESP_DECERR;
      mem().wr_err.push_back(r);
    end

    repeat (4) @(negedge i_clk);
    rst_n = 1'b1;
    fork
      begin
        wait (reads_done == N_READS && writes_done == N_WRITES);
      end
      begin
        repeat (400000) @(posedge i_clk);
        fail("watchdog: traffic did not finish");
      end
    join_any
    repeat (20) @(posedge i_clk);

    // CHECKS
    memory = mem();
    foreach (ref_bytes[a]) begin
      if (!mem().written.exists(a) || mem().data[a] !== ref_bytes[a]) begin
        fail($sformatf("byte 0x%0h not committed as written", a));
        break;
      end
    end
    foreach (memory.written[a]) begin
      if (!ref_bytes.exists(a)) begin
        fail($sformatf("byte 0x%0h committed without a strobe", a));
        break;
      end
    end
    if (u_mem.max_out_rd < 16) fail($sformatf("only %0d reads outstanding", u_mem.max_out_rd));
    if (u_mem.rd_long_latency == 0) fail("no read slower than 200 cycles");
    if (interleaved == 0) fail("no read interleaving between IDs");
    if (u_mem.rd_err_beats == 0) fail("no read error response");
    if (u_mem.wr_err_bursts == 0) fail("no write error response");
    errors += u_check.errors;
    $display("axi test: %0d reads, %0d writes, max %0d/%0d outstanding, %0d interleaved beats, %0d slow reads",
             reads_done, writes_done, u_mem.max_out_rd, u_mem.max_out_wr, interleaved,
             u_mem.rd_long_latency);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "axi test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
