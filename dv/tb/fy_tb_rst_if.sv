// Controller reset driven by the testbench.
interface fy_tb_rst_if;
  logic cresetn;
endinterface
