// Controller reset driven by the testbench.
interface fy_tb_rst_if;
  logic cresetn;
  bit   applied = 1'b0;  // every reset has had its first falling edge
endinterface
