# ============================================================================
# gls_boot.S : hart 0 program of the gate-level run
# ============================================================================

        .section .text.init, "ax", @progbits
        .globl  _start

# ---------------------------------------------------------------- sum of squares
# The loop branch is taken GLS_TERMS - 1 times and then falls through.
_start:
        li      t0, 0
        li      t1, 1
        li      t2, GLS_TERMS
square:
        mul     t3, t1, t1
        add     t0, t0, t3
        addi    t1, t1, 1
        ble     t1, t2, square

# ---------------------------------------------------------------- own tile memory
        li      t4, GLS_TILE_WORD
        sd      t0, 0(t4)
        li      t5, GLS_ADDEND
        amoadd.d t6, t5, (t4)
        ld      a1, 0(t4)

# A wrong old value from amoadd.d ends the program with code 1.
        li      a3, 3
        bne     t6, t0, finish

# ---------------------------------------------------------------- results and end
        la      a2, gls_result
        sd      t0, 0(a2)
        sd      t6, 8(a2)
        sd      a1, 16(a2)
        li      a3, 1
finish:
        fence
        la      a4, tohost
        sd      a3, 0(a4)
park:   wfi
        j       park

        .section .data
        .balign 64
        .globl  gls_result
gls_result:
        .dword  0, 0, 0

        .section .tohost, "aw", @progbits
        .balign 64
        .globl  tohost
tohost: .dword  0
