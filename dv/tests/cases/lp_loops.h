// counted loops: s2 counts the iterations, s5 the executions
.macro lp_one trip, reps
  li s5, \reps
1:
  li s2, \trip
  j 2f
  .balign 64
2:
  addi s0, s0, 1
  addi s2, s2, -1
  bnez s2, 2b
  addi s5, s5, -1
  bnez s5, 1b
.endm

// the body runs over two fetch blocks, so the back edge sits in the second
.macro lp_multi trip, reps
  li s5, \reps
1:
  li s2, \trip
  j 2f
  .balign 64
2:
  addi s0, s0, 1
  xor s3, s3, s0
  slli s4, s3, 3
  add s3, s3, s4
  srli s4, s3, 7
  xor s3, s3, s4
  addi s0, s0, 3
  xor s3, s3, s0
  slli s4, s3, 5
  add s3, s3, s4
  srli s4, s3, 11
  xor s3, s3, s4
  addi s0, s0, 5
  xor s3, s3, s0
  slli s4, s3, 2
  add s3, s3, s4
  srli s4, s3, 9
  xor s3, s3, s4
  addi s2, s2, -1
  bnez s2, 2b
  addi s5, s5, -1
  bnez s5, 1b
.endm
