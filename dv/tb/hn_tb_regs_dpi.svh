// ============================================================================
// hn_tb_regs_dpi.svh : values of the register header through DPI-C
// ============================================================================

import "DPI-C" function longint hn_regs_value(input string name, output int found);
