#define GM_EXIT_DEVICE 0x100000
#define GM_EXIT_PASS 0x5555

.macro gm_exit
  li t0, GM_EXIT_DEVICE
  li t1, GM_EXIT_PASS
  sw t1, 0(t0)
1:
  j 1b
.endm

.macro gm_boot
  .section .text.init, "ax"
  .globl _start
_start:
  la sp, gm_stack_top
  la t0, gm_machine_trap
  csrw mtvec, t0
.endm

.macro gm_pmp_open
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
.endm

.macro gm_stack size=16384
  .section .bss
  .balign 16
  .space \size
gm_stack_top:
.endm
