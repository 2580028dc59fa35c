// CAN ingress testbench clock and reset

interface can_ingress_tb_if (
  input logic clk
);
  logic rst_n;
  logic init_done;
endinterface
