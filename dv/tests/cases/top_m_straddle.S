#include "gm_test.h"

  gm_boot
  li s0, 50
1:
  addi s0, s0, -1
  bnez s0, 1b
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

# placed by the testbench at the end of the physical space, where the block starts from reset
  .section .s2m, "ax"
  .option push
  .option norvc
gm_top_code:
# the first half of a 32-bit addi in the last halfword of the space
  .2byte 0x0513
gm_top_code_end:
  .option pop

  gm_stack
