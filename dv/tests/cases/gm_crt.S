#include "gm_test.h"

  gm_boot
  call main
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack 65536
