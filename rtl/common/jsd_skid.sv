// Two-entry register slice that registers valid, data and ready.
module jsd_skid #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push_valid,
    output logic             o_push_ready,
    input  logic [WIDTH-1:0] i_push_data,
    output logic             o_pop_valid,
    input  logic             i_pop_ready,
    output logic [WIDTH-1:0] o_pop_data
);

  logic             out_valid_r;
  logic             out_valid_nxt;
  logic [WIDTH-1:0] out_data_r;
  logic [WIDTH-1:0] out_data_nxt;
  logic             out_load;
  logic             skid_valid_r;
  logic             skid_valid_nxt;
  logic [WIDTH-1:0] skid_data_r;
  logic             skid_load;
  logic             push_fire;
  logic             out_free;

  assign o_push_ready = !skid_valid_r;
  assign o_pop_valid  = out_valid_r;
  assign o_pop_data   = out_data_r;

  assign push_fire    = i_push_valid && o_push_ready;
  assign out_free     = !out_valid_r || i_pop_ready;

  // NEXT STATE
  always_comb begin
    out_valid_nxt  = out_valid_r;
    out_data_nxt   = i_push_data;
    out_load       = 1'b0;
    skid_valid_nxt = skid_valid_r;
    skid_load      = 1'b0;

    if (out_free) begin
      if (skid_valid_r) begin
        out_valid_nxt  = 1'b1;
        out_data_nxt   = skid_data_r;
        out_load       = 1'b1;
        skid_valid_nxt = 1'b0;
      end else begin
        out_valid_nxt = push_fire;
        out_load      = push_fire;
      end
    end else if (push_fire) begin
      skid_valid_nxt = 1'b1;
      skid_load      = 1'b1;
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_data_r <= out_data_nxt;
    end
    if (skid_load) begin
      skid_data_r <= i_push_data;
    end
  end

  // ASSERTIONS
  default disable iff (!i_rst_n);
  default clocking @(posedge i_clk);
  endclocking

  a_controls_known :
  assert property (!$isunknown({i_push_valid, i_pop_ready}));

  a_pop_valid_held :
  assert property (o_pop_valid && !i_pop_ready |=> o_pop_valid);

  a_pop_data_stable :
  assert property (o_pop_valid && !i_pop_ready |=> $stable(o_pop_data));

  a_skid_behind_out :
  assert property (skid_valid_r |-> out_valid_r);

  a_skid_only_on_stall :
  assert property ($rose(skid_valid_r) |-> $past(out_valid_r && !i_pop_ready && i_push_valid));

endmodule
