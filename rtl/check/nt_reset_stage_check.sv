module nt_reset_stage_check #(
    parameter int UNITS  = 1,
    parameter int STAGES = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic [UNITS-1:0] unit_rst_n
);

  // every unit follows the pin
  assert property (@(posedge clk) !rst_n |-> ##STAGES unit_rst_n == '0);
  assert property (@(posedge clk) rst_n |-> ##STAGES unit_rst_n == '1);

endmodule
