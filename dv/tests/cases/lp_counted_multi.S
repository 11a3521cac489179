#include "gm_test.h"
#include "lp_loops.h"

  gm_boot
  li s0, 0
  li s3, 1
  lp_multi 3, 40
  lp_multi 17, 30
  lp_multi 100, 16
  lp_multi 700, 12
  lp_multi 1000, 12
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack
