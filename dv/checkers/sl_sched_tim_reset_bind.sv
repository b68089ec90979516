// Timing set of the scheduler checker in a bench without the register file
`include "sl_defs.vh"

bind sl_sched sl_sched_tim_view u_tim_view (
    .tim0(`SL_TIM0_RESET),
    .tim1(`SL_TIM1_RESET),
    .tim3(`SL_TIM3_RESET)
);
