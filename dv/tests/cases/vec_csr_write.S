/* ==========================================================================
 * vec_csr_write.S : vector CSR writes, vstart beyond its writable bits
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* vstart has only the bits that hold the largest element index, 511 at
   VLEN 512, so a write keeps the low nine bits of its value. */

        .text
        .globl  main
main:
        NK_VECTOR_INIT

        /* ------------------------------------------------------------ vstart */
        li      t0, 0x1ff
        csrw    vstart, t0
        csrr    a0, vstart
        NK_EXPECT a0, 0x1ff, 1
        li      t0, 0x205
        csrw    vstart, t0
        csrr    a1, vstart
        NK_EXPECT a1, 0x5, 2
        li      t0, 0x8000000000000003
        csrw    vstart, t0
        csrr    a2, vstart
        NK_EXPECT a2, 0x3, 3
        csrs    vstart, 0x10
        csrr    a3, vstart
        NK_EXPECT a3, 0x13, 4
        csrc    vstart, 0x1
        csrr    a4, vstart
        NK_EXPECT a4, 0x12, 5
        csrw    vstart, zero

        /* ------------------------------------------------------------ vxrm, vxsat and vcsr */
        csrwi   vxrm, 3
        csrwi   vxsat, 1
        csrr    a5, vcsr
        NK_EXPECT a5, 0x7, 6
        li      t0, 0xfa
        csrw    vcsr, t0
        csrr    a6, vxrm
        NK_EXPECT a6, 0x1, 7
        csrr    a7, vxsat
        NK_EXPECT a7, 0x0, 8
        csrwi   vxsat, 3
        csrr    a7, vxsat
        NK_EXPECT a7, 0x1, 9
        csrwi   vcsr, 0

        li      a0, 0
        ret
