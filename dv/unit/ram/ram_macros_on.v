// Selects the macro build of the RAM wrapper for the files that follow
`define SL_RAM_MACROS
