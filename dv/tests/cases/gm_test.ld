OUTPUT_ARCH(riscv)
ENTRY(_start)
SECTIONS
{
  .text 0x80000000 : { *(.text.init) *(.text .text.*) }
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  .data : { *(.data .data.* .sdata .sdata.*) }
  .bss : { *(.bss .bss.* .sbss .sbss.* COMMON) }
  .pt 0x80010000 : { *(.pt) }
  .s1g 0x80100000 : { *(.s1g) }
  .s2m 0x80200000 : { *(.s2m) }
  .s4k 0x80300000 : { *(.s4k) }
  .u2m 0x80400000 : { *(.u2m) }
  .smc 0x80500000 : { *(.smc) }
  .far 0xc0000000 : { *(.far) }
}
