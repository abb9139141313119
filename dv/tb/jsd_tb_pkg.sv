`timescale 1ns / 1ps
package jsd_tb_pkg;

  // REGISTER MAP
  localparam logic [11:0] REG_ID         = 12'h000;
  localparam logic [11:0] REG_VERSION    = 12'h004;
  localparam logic [11:0] REG_CTRL       = 12'h008;
  localparam logic [11:0] REG_STATUS     = 12'h00C;
  localparam logic [11:0] REG_PROD_IDX   = 12'h010;
  localparam logic [11:0] REG_CONS_IDX   = 12'h014;
  localparam logic [11:0] REG_ABORT      = 12'h018;
  localparam logic [11:0] REG_LAST_STAT  = 12'h01C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] REG_JOB_STAT   = 12'h400;
  localparam logic [11:0] REG_RING       = 12'h800;

  localparam logic [31:0] ID_VALUE = 32'h4A53_4400;

  // STATUS WORD BITS
  localparam int unsigned ST_DONE     = 8;
  localparam int unsigned ST_ABORTED  = 9;
  localparam int unsigned ST_BAD_DESC = 10;
  localparam int unsigned ST_SINGULAR = 11;
  localparam int unsigned ST_BUS_ERR  = 12;

  localparam logic [31:0] ST_KILL_MASK = (32'd1 << ST_ABORTED) | (32'd1 << ST_BAD_DESC)
                                       | (32'd1 << ST_BUS_ERR);

  localparam logic [1:0] RESP_OKAY   = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  // Every random stream of the testbench comes from its own xorshift state, so a
  // run is repeatable across simulators for one test seed.
  function automatic logic [31:0] xorshift(logic [31:0] state);
    logic [31:0] x;
    x = (state == 0) ? 32'h1234_5678 : state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  function automatic logic [31:0] seed_mix(int unsigned seed, int unsigned salt);
    logic [31:0] x;
    x = 32'h9E37_79B9 * (seed + 1) ^ (salt * 32'h85EB_CA6B);
    repeat (4) x = xorshift(x);
    return x;
  endfunction

  // ADDRESS RANGES
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;   // exclusive
    logic [1:0]      resp;
  } range_t;

  // MEMORY AND SCOREBOARD
  class jsd_tb_mem;
    logic [7:0]   data[longint unsigned];
    bit           written[longint unsigned];
    int           expect_job[longint unsigned];
    logic [7:0]   expect_byte[longint unsigned];
    range_t       rd_err[$];
    range_t       wr_err[$];
    range_t       out_region[$];
    int unsigned  stray_writes;

    function void load_word(longint unsigned addr, logic [31:0] word);
      for (int i = 0; i < 4; i++) data[addr + i] = word[8*i +: 8];
    endfunction

    function logic [7:0] peek(longint unsigned addr);
      if (data.exists(addr)) return data[addr];
      return 8'h00;
    endfunction

    function logic [127:0] read_beat(longint unsigned addr);
      logic [127:0] beat;
      for (int i = 0; i < 16; i++) beat[8*i +: 8] = peek(addr + i);
      return beat;
    endfunction

    function logic [1:0] read_resp(longint unsigned addr);
      foreach (rd_err[i]) begin
        if (addr < rd_err[i].hi && rd_err[i].lo < addr + 16) return rd_err[i].resp;
      end
      return RESP_OKAY;
    endfunction

    function logic [1:0] write_resp(longint unsigned addr);
      foreach (wr_err[i]) begin
        if (addr < wr_err[i].hi && wr_err[i].lo < addr + 16) return wr_err[i].resp;
      end
      return RESP_OKAY;
    endfunction

    function bit in_output(longint unsigned addr);
      foreach (out_region[i]) begin
        if (addr >= out_region[i].lo && addr < out_region[i].hi) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Beats in an error range are not committed, as a slave that answers with
    // an error keeps its memory.
    function void write_beat(longint unsigned addr, logic [127:0] beat, logic [15:0] strb);
      if (write_resp(addr) != RESP_OKAY) return;
      for (int i = 0; i < 16; i++) begin
        if (strb[i]) begin
          if (!in_output(addr + i)) begin
            stray_writes++;
            $error("write outside every output region at byte 0x%0h", addr + i);
          end
          data[addr + i] = beat[8*i +: 8];
          written[addr + i] = 1'b1;
        end
      end
    endfunction

    function void clear_written();
      written.delete();
    endfunction
  endclass

  // JOB REGISTRY
  typedef struct {
    int unsigned     seq;
    int unsigned     entry;
    int unsigned     budget;
    int unsigned     nsc;
    bit              bad;
    longint unsigned h_lo;
    longint unsigned h_len;
    longint unsigned y_lo;
    longint unsigned y_len;
    longint unsigned o_lo;
    longint unsigned o_len;
    int unsigned     disp_count;
    int unsigned     rel_count;
    longint unsigned h_read;
    longint unsigned y_read;
    longint unsigned max_latency;
    int unsigned     late;         // releases past the bound, judged by late_check
    int unsigned     late_sc;      // first late subcarrier
    longint unsigned late_cycles;  // and its latency
    bit              killed;       // retirement status had a kill flag
    longint unsigned ring_cycle;     // cycle of the doorbell that rang it
    longint unsigned h_first_cycle;  // cycle of its first H read address
    longint unsigned full_at_ring;   // cycles with every read credit taken, up to the doorbell
    longint unsigned full_at_h;      // and up to the first H read address
    bit              out_done;       // its last output beat was taken at the port
    longint unsigned kill_cycle;     // rising edge of the ABORT write or error response that killed it
  } job_t;

  // Numbers of one test file line after its command
  typedef longint unsigned cmd_args_t[11];

  class jsd_tb_jobs;
    job_t        list[$];
    int unsigned aborted_seen;

    function void clear();
      list.delete();
    endfunction

    function int find_seq(int unsigned seq);
      foreach (list[i]) if (list[i].seq == seq) return i;
      return -1;
    endfunction

    // A write beat taken at the port that holds the last byte of a job's
    // output region ends that job's output.
    function void note_write(longint unsigned addr);
      foreach (list[i]) begin
        if (!list[i].bad && list[i].o_len != 0 && list[i].o_lo + list[i].o_len - 1 >= addr
            && list[i].o_lo + list[i].o_len - 1 < addr + 16)
          list[i].out_done = 1'b1;
      end
    endfunction
  endclass

  jsd_tb_mem  mem_handle;
  jsd_tb_jobs jobs_handle;

  function automatic jsd_tb_jobs jobs();
    if (jobs_handle == null) jobs_handle = new();
    return jobs_handle;
  endfunction

  function automatic jsd_tb_mem mem();
    if (mem_handle == null) mem_handle = new();
    return mem_handle;
  endfunction

endpackage
