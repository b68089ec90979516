// Timing set of the scheduler checker inside the block. The scheduler has no
// port for TIM0, TIM1 and TIM3, so the view reads the register file's outputs
// from the enclosing sl_ddrc.
`include "sl_defs.vh"

bind sl_sched sl_sched_tim_view u_tim_view (
    .tim0(sl_ddrc.cfg_tim[0*`SL_APB_DATA_W+:`SL_APB_DATA_W]),
    .tim1(sl_ddrc.cfg_tim[1*`SL_APB_DATA_W+:`SL_APB_DATA_W]),
    .tim3(sl_ddrc.cfg_tim[3*`SL_APB_DATA_W+:`SL_APB_DATA_W])
);
