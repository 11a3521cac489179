#include "gm_test.h"

// sequences of lines run one at a time after a fence.i, so that every line of a run misses the cache

.macro lines count
  .rept \count
  addi a0, a0, 1
  xor a1, a1, a0
  j 1f
  .balign 64
1:
  .endr
.endm

.macro runs count, sequence
  li s2, \count
1:
  fence.i
  call \sequence
  addi s2, s2, -1
  bnez s2, 1b
.endm

  gm_boot
#if defined(SHARED)
  // two sequences through one line, then runs that enter at that line
  li s3, 6
2:
  fence.i
  li s1, 0
  call sequence_a
  fence.i
  li s1, 1
  call sequence_b
  fence.i
  li s1, 0
  call tpf_shared
  addi s3, s3, -1
  bnez s3, 2b
#elif defined(LONG)
  // forty lines, five times the window
  runs 5, sequence_long
#else
  // a short sequence, enough other records to wrap the history past it, and the short one again
  runs 2, sequence_short
  runs 30, sequence_other
  runs 3, sequence_short
#endif
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  .section .s2m, "ax"
  .balign 64
sequence_a:
  lines 4
  j tpf_shared
after_shared_a:
  lines 3
  ret

  .balign 64
sequence_b:
  lines 3
  j tpf_shared
after_shared_b:
  lines 4
  ret

  .balign 64
tpf_shared:
  addi a0, a0, 1
  bnez s1, after_shared_b
  j after_shared_a

  .balign 64
sequence_long:
  lines 40
  ret

  .balign 64
sequence_short:
  lines 16
  ret

  .balign 64
sequence_other:
  lines 128
  ret

  gm_stack
