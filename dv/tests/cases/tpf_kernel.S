#include "gm_test.h"

#ifndef PASSES
#define PASSES 3
#endif

// 192 lines, six to each of 32 cache sets, so a 4-way cache misses on them every pass; each line
// jumps to the next in the order j -> (13 j + 7) mod 192, which visits every line once per pass
#define LINES 192
#define SETS 32

  gm_boot
  li s0, PASSES + 1
  la t0, tpf_pass
  jr t0

  .balign 4
gm_machine_trap:
  gm_exit

  .section .s1g, "ax"
  .altmacro

.macro goto line
  j kernel_line_\line
.endm

.macro kernel_line line
  .org ((\line / SETS) * 16384 + (\line % SETS) * 64)
kernel_line_\line:
  .if \line == 0
tpf_pass:
  addi s0, s0, -1
  beqz s0, kernel_done
  .else
  addi a0, a0, 1
  xor a1, a1, a0
  add a2, a2, a1
  .endif
  goto %((\line * 13 + 7) % LINES)
.endm

  .set line, 0
  .rept LINES
  kernel_line %line
  .set line, line + 1
  .endr

  .org (LINES / SETS) * 16384
kernel_done:
  gm_exit

  gm_stack
