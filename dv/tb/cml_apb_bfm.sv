// APB3 master bus-functional model for the slice register port.
module cml_apb_bfm
  import cml_pkg::*;
  import cml_tb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic                  o_psel,
    output logic                  o_penable,
    output logic                  o_pwrite,
    output logic [APB_ADDR_W-1:0] o_paddr,
    output logic [APB_DATA_W-1:0] o_pwdata,
    input  logic [APB_DATA_W-1:0] i_prdata,
    input  logic                  i_pready,
    input  logic                  i_pslverr
);

  int unsigned timeout = 4000;
  int unsigned transfers = 0;
  longint first_transfer = -1;
  int last_wait = 0;  // access cycles with PREADY low in the last transfer
  bit hold_mode = 0;  // a test drives the pins directly

  always @(posedge i_clk) begin
    if (!i_rst_n && !hold_mode) begin
      o_psel    <= 1'b0;
      o_penable <= 1'b0;
    end
    if (o_psel && o_penable && i_pready) begin
      transfers++;
      if (first_transfer < 0) first_transfer = cycle_count;
    end
  end

  task automatic access (input bit write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                         output bit slverr);
    int waits;
    @(posedge i_clk);
    o_psel    <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite  <= write;
    o_paddr   <= addr;
    o_pwdata  <= wdata;
    @(posedge i_clk);
    o_penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge i_clk);
      if (!i_rst_n) tb_fail("reset during an APB access");
      if (i_pready) break;
      waits++;
      if (waits > timeout) tb_fail($sformatf("APB access to %03h never completed", addr));
    end
    last_wait = waits;
    rdata = i_prdata;
    slverr = i_pslverr;
    tb_trace($sformatf(
             "APB %s %03h data %08h%s",
             pick(
                 write, "write", "read"
             ),
             addr,
             write ? wdata : rdata,
             pick(
                 slverr, " PSLVERR", ""
             )
             ));
    o_psel    <= 1'b0;
    o_penable <= 1'b0;
  endtask

  // Pins held across reset by a directed test
  task automatic hold_setup(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] wdata);
    o_psel    <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite  <= write;
    o_paddr   <= addr;
    o_pwdata  <= wdata;
  endtask

  task automatic hold_enable();
    o_penable <= 1'b1;
  endtask

  task automatic hold_release();
    o_psel    <= 1'b0;
    o_penable <= 1'b0;
  endtask

  a_prdata_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_psel && o_penable && i_pready &&
                   !o_pwrite |-> !$isunknown(
      {i_prdata, i_pslverr}
  ))
  else tb_fail("X on APB read data");

endmodule
