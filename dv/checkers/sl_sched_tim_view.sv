// Timing set as the scheduler checker sees it
`include "sl_defs.vh"

module sl_sched_tim_view (
    input logic [`SL_APB_DATA_W-1:0] tim0,
    input logic [`SL_APB_DATA_W-1:0] tim1,
    input logic [`SL_APB_DATA_W-1:0] tim3
);
endmodule
