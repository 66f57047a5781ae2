interface zam_tb_clock_if (
    input logic clk
);
endinterface
