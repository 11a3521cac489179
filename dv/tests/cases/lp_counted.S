#include "gm_test.h"
#include "lp_loops.h"

  gm_boot
  li s0, 0
  lp_one 3, 40
  lp_one 17, 30
  lp_one 100, 16
  lp_one 700, 12
  lp_one 1000, 12
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack
