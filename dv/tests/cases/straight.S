#include "gm_test.h"

  gm_boot
  .option push
  .option norvc
  .rept 8192
  addi a0, a0, 1
  .endr
  .option pop
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack
