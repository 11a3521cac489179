#include "gm_test.h"

.macro pad_to_line_end
  .balign 64
  .rept 31
  c.nop
  .endr
.endm

.macro pad_to_page_end
  .balign 4096
  .skip 4064
.endm

.macro page_entry name
\name:
  .rept 15
  c.nop
  .endr
.endm

  gm_boot
  li s0, 64
loop:
  andi a0, s0, 1
  la t3, indirect_landing
  call line_cond
  call line_call
  call line_jump
  call line_indirect
  call line_ret
  call page_cond
  call page_call
  call page_jump
  call page_indirect
  call page_ret
  call line_load
  addi s0, s0, -1
  bnez s0, loop
  gm_exit

helper:
  addi a2, a2, 1
  jr t0

indirect_landing:
  addi a3, a3, 1
  ret

  .option push
  .option norvc

  .balign 64
line_cond:
  .option rvc
  .rept 31
  c.nop
  .endr
  .option norvc
  beqz a0, 1f
  addi a1, a1, 1
1:
  ret

  .balign 64
line_call:
  .option rvc
  .rept 31
  c.nop
  .endr
  .option norvc
  jal t0, helper
  ret

  .balign 64
line_jump:
  .option rvc
  .rept 31
  c.nop
  .endr
  .option norvc
  jal zero, 1f
  addi a1, a1, 5
1:
  ret

  .balign 64
line_indirect:
  .option rvc
  .rept 31
  c.nop
  .endr
  .option norvc
  jalr zero, 0(t3)

  .balign 64
line_ret:
  .option rvc
  .rept 31
  c.nop
  .endr
  .option norvc
  jalr zero, 0(ra)

  .balign 64
line_load:
  .option rvc
  .rept 31
  c.nop
  .endr
  .option norvc
  addi a4, a4, 1
  ret

  pad_to_page_end
  .option rvc
  page_entry page_cond
  .option norvc
  beqz a0, 1f
  addi a1, a1, 1
1:
  ret

  pad_to_page_end
  .option rvc
  page_entry page_call
  .option norvc
  jal t0, helper
  ret

  pad_to_page_end
  .option rvc
  page_entry page_jump
  .option norvc
  jal zero, 1f
  addi a1, a1, 5
1:
  ret

  pad_to_page_end
  .option rvc
  page_entry page_indirect
  .option norvc
  jalr zero, 0(t3)

  pad_to_page_end
  .option rvc
  page_entry page_ret
  .option norvc
  jalr zero, 0(ra)

  .option pop

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack
