# ============================================================================
# gls_boot.S : hart 0 program of the gate-level run
# ============================================================================

        .section .text.init, "ax", @progbits
        .globl  _start

# ---------------------------------------------------------------- sum of squares
# The branch history counters start unknown in a simulation from X, so the
# program takes no conditional branch and the loop is unrolled.
_start:
        li      t0, 0
        .set    term, 1
        .rept   GLS_TERMS
        li      t1, term
        mul     t3, t1, t1
        add     t0, t0, t3
        .set    term, term + 1
        .endr

# ---------------------------------------------------------------- own tile memory
        li      t4, GLS_TILE_WORD
        sd      t0, 0(t4)
        li      t5, GLS_ADDEND
        amoadd.d t6, t5, (t4)
        ld      a1, 0(t4)

# ---------------------------------------------------------------- results and end
        la      a2, gls_result
        sd      t0, 0(a2)
        sd      t6, 8(a2)
        sd      a1, 16(a2)
        fence
        li      a3, 1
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
