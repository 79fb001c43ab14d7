# Start-up and mode entry of the cross-check program

#define MSTATUS_MPP_M (3 << 11)
#define MSTATUS_MPP_S (1 << 11)
#define MSTATUS_SPP (1 << 8)
#define HSTATUS_SPV (1 << 7)
#define MODE_S 0
#define MODE_U 1
#define MODE_VS 2

  .section .text.start
  .globl _start
_start:
  la sp, stack_top
  la t0, trap_entry
  csrw mtvec, t0
  call main
1:
  j 1b

# Every trap lands here in M mode
  .align 4
trap_entry:
  la t0, trap_record
  csrr t1, mcause
  sd t1, 0(t0)
  csrr t1, mtval
  sd t1, 8(t0)
  csrr t1, mtval2
  sd t1, 16(t0)
  csrr t1, mtinst
  sd t1, 24(t0)
  sd a1, 32(t0)
  csrr t1, mstatus
  sd t1, 40(t0)
  la t0, saved_context
  ld sp, 0(t0)
  ld ra, 8(t0)
  ret

# run_access(va, mode, stub_pc): load from va in the given mode, return after the trap
  .globl run_access
run_access:
  la t0, saved_context
  sd sp, 0(t0)
  sd ra, 8(t0)

  # Clear MPV with an mret into M mode. QEMU 10.0 ignores writes of
  # mstatus.MPV from M mode, and a trap from V=1 leaves it set.
  li t0, MSTATUS_MPP_M
  csrw mstatus, t0
  la t0, 2f
  csrw mepc, t0
  mret
2:
  hfence.gvma zero, zero
  hfence.vvma zero, zero
  sfence.vma
  csrw hstatus, zero
  li t0, MODE_VS
  bgeu a1, t0, 3f

  # S or U: straight from M mode
  li t0, MSTATUS_MPP_S
  li t1, MODE_S
  beq a1, t1, 4f
  li t0, 0
4:
  csrw mstatus, t0
  csrw mepc, a2
  mret

  # VS or VU: mret to HS mode, then sret with hstatus.SPV set
3:
  li t0, HSTATUS_SPV
  csrw hstatus, t0
  li t0, MSTATUS_MPP_S | MSTATUS_SPP
  li t1, MODE_VS
  beq a1, t1, 5f
  li t0, MSTATUS_MPP_S
5:
  csrw mstatus, t0
  csrw sepc, a2
  la t0, hs_launch
  csrw mepc, t0
  mret

  .align 4
hs_launch:
  sret

# Position-independent, so U and VU can run it from the user alias
  .align 4
  .globl load_stub
load_stub:
  ld a1, 0(a0)
  ecall

  .data
  .align 3
  .globl trap_record
trap_record:
  .zero 48
saved_context:
  .zero 16

  .section .rodata
  .globl case_text
  .globl case_text_end
case_text:
  .incbin CASE_FILE
case_text_end:
  .byte 0
