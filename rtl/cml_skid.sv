// Two-entry register slice that cuts the ready path.
module cml_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             main_valid_r;
  logic [WIDTH-1:0] main_data_r;
  logic             spare_valid_r;
  logic [WIDTH-1:0] spare_data_r;

  assign o_ready = !spare_valid_r;
  assign o_valid = main_valid_r;
  assign o_data  = main_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_valid_r  <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      if (!main_valid_r || i_ready) begin
        main_valid_r  <= spare_valid_r || i_valid;
        spare_valid_r <= 1'b0;
      end else if (i_valid && o_ready) begin
        spare_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!main_valid_r || i_ready) main_data_r <= spare_valid_r ? spare_data_r : i_data;
    else if (i_valid && o_ready) spare_data_r <= i_data;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_hold_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid);
  a_hold_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> $stable(o_data));
`endif

endmodule
