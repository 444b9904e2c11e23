// Meuse-RT low-power coordination: states and timer widths

/* verilator lint_off UNUSEDPARAM */

// coordinator states
localparam MRT_LPC_STATE_W = 2;
localparam [1:0] MRT_LPC_OPEN = 2'd0;
localparam [1:0] MRT_LPC_GRANTED = 2'd1;
localparam [1:0] MRT_LPC_LOW = 2'd2;

// the pending timeout counts in units of 16 cycles
localparam MRT_LPC_TICK_W = 4;
localparam MRT_LPC_TIMER_W = 20;

// cycles after entry before a hop found out of LOW_POWER wakes the other
localparam MRT_LPC_SETTLE_W = 2;

// port index
localparam MRT_LPC_PORTS = 2;
localparam MRT_LPC_A = 0;
localparam MRT_LPC_B = 1;

/* verilator lint_on UNUSEDPARAM */
