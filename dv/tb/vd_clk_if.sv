// Clock handle for the environment's waits.
interface vd_clk_if (
    input logic clk
);
endinterface
