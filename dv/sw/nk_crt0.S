/* ==========================================================================
 * nk_crt0.S : start-up, trap entry and program end
 * ========================================================================== */
#include "nk_test.h"

        .section .text.init, "ax", @progbits
        .globl  _start
_start:
        /* ------------------------------------------------------------ registers */
        /* Reset leaves the register file undefined, so every register is
           written before the first read. */
        li      x1, 0
        li      x2, 0
        li      x3, 0
        li      x4, 0
        li      x5, 0
        li      x6, 0
        li      x7, 0
        li      x8, 0
        li      x9, 0
        li      x10, 0
        li      x11, 0
        li      x12, 0
        li      x13, 0
        li      x14, 0
        li      x15, 0
        li      x16, 0
        li      x17, 0
        li      x18, 0
        li      x19, 0
        li      x20, 0
        li      x21, 0
        li      x22, 0
        li      x23, 0
        li      x24, 0
        li      x25, 0
        li      x26, 0
        li      x27, 0
        li      x28, 0
        li      x29, 0
        li      x30, 0
        li      x31, 0

        .option push
        .option norelax
        la      gp, __global_pointer$
        .option pop

        /* ------------------------------------------------------------ stack */
        csrr    a0, mhartid
        la      sp, __stack_top
        slli    t0, a0, 13
        sub     sp, sp, t0

        /* ------------------------------------------------------------ traps */
        la      t0, nk_trap_entry
        csrw    mtvec, t0

        /* ------------------------------------------------------------ vector state */
        /* Only the CSR is touched here, so that scalar programs run without
           the vector unit; vector programs clear their registers with
           NK_VECTOR_INIT. */
        li      t0, MSTATUS_VS_INITIAL
        csrs    mstatus, t0

        /* ------------------------------------------------------------ program */
        csrr    a0, mhartid
        call    main
        csrr    t0, mhartid
        bnez    a0, nk_exit
        bnez    t0, nk_park
        j       nk_exit

/* Hart 0 ends the program; other harts that return zero wait here. */
        .globl  nk_park
nk_park:
        wfi
        j       nk_park

/* a0 = 0 passes, any other value fails with that code. */
        .globl  nk_exit
nk_exit:
        slli    a0, a0, 1
        ori     a0, a0, 1
        fence
        la      t0, tohost
        sd      a0, 0(t0)
1:      j       1b

/* ==========================================================================
 * Trap entry: saves every register and calls nk_handle_trap
 * ========================================================================== */
        .text
        .balign 64
        .globl  nk_trap_entry
nk_trap_entry:
        addi    sp, sp, -256
        sd      x1, 8(sp)
        sd      x3, 24(sp)
        sd      x4, 32(sp)
        sd      x5, 40(sp)
        sd      x6, 48(sp)
        sd      x7, 56(sp)
        sd      x8, 64(sp)
        sd      x9, 72(sp)
        sd      x10, 80(sp)
        sd      x11, 88(sp)
        sd      x12, 96(sp)
        sd      x13, 104(sp)
        sd      x14, 112(sp)
        sd      x15, 120(sp)
        sd      x16, 128(sp)
        sd      x17, 136(sp)
        sd      x18, 144(sp)
        sd      x19, 152(sp)
        sd      x20, 160(sp)
        sd      x21, 168(sp)
        sd      x22, 176(sp)
        sd      x23, 184(sp)
        sd      x24, 192(sp)
        sd      x25, 200(sp)
        sd      x26, 208(sp)
        sd      x27, 216(sp)
        sd      x28, 224(sp)
        sd      x29, 232(sp)
        sd      x30, 240(sp)
        sd      x31, 248(sp)
        addi    t0, sp, 256
        sd      t0, 16(sp)

        mv      a0, sp
        csrr    a1, mcause
        csrr    a2, mepc
        csrr    a3, mtval
        call    nk_handle_trap
        csrw    mepc, a0

        ld      x1, 8(sp)
        ld      x3, 24(sp)
        ld      x4, 32(sp)
        ld      x5, 40(sp)
        ld      x6, 48(sp)
        ld      x7, 56(sp)
        ld      x8, 64(sp)
        ld      x9, 72(sp)
        ld      x10, 80(sp)
        ld      x11, 88(sp)
        ld      x12, 96(sp)
        ld      x13, 104(sp)
        ld      x14, 112(sp)
        ld      x15, 120(sp)
        ld      x16, 128(sp)
        ld      x17, 136(sp)
        ld      x18, 144(sp)
        ld      x19, 152(sp)
        ld      x20, 160(sp)
        ld      x21, 168(sp)
        ld      x22, 176(sp)
        ld      x23, 184(sp)
        ld      x24, 192(sp)
        ld      x25, 200(sp)
        ld      x26, 208(sp)
        ld      x27, 216(sp)
        ld      x28, 224(sp)
        ld      x29, 232(sp)
        ld      x30, 240(sp)
        ld      x31, 248(sp)
        addi    sp, sp, 256
        mret

/* An unexpected trap ends the program with code 0x100 + mcause. */
        .weak   nk_handle_trap
nk_handle_trap:
        andi    a0, a1, 0xff
        addi    a0, a0, 0x100
        j       nk_exit

/* ==========================================================================
 * Program end word, watched by the testbench and QEMU
 * ========================================================================== */
        .section .tohost, "aw", @progbits
        .balign 64
        .globl  tohost
        .type   tohost, @object
        .size   tohost, 8
tohost: .dword  0
        .globl  fromhost
        .type   fromhost, @object
        .size   fromhost, 8
fromhost: .dword 0
