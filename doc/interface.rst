=====================================
Nootka-MC Interface Specification
=====================================

.. contents::
   :depth: 2

1 Overview
==========

Nootka-MC is a cluster of 16 tiles on a 4x4 mesh with three edge nodes. Each
tile holds one RV64IMA_Zicsr hart (nk_core), a vector unit with four active
64-bit lanes and one spare (nk_vseq, nk_lane, nk_xlane, nk_vlsu), 128 KiB of
tile memory in eight banks (nk_smem), a network interface (nk_ni) and a
five-port router (nk_rtr). The edge nodes are nk_axi on the west edge of every
row, nk_part on the east edge of row 0 and nk_lhm on the east edge of row 1.
Tile (x, y) has tile number 4y + x, and its hart has the same hart ID.

The whole cluster runs on clk_i (400 MHz, 2.5 ns). The lane under test by
nk_lhm runs its functional units on clk_test_i through a glitch-free clock
selector. There is one reset domain. rst_ni is asserted asynchronously and
released through a two-flop synchronizer on clk_i, so the cluster leaves reset
on the second rising edge of clk_i after rst_ni rises.

All widths, field positions and codes in this document are defined once in
the include files of rtl/include, which are listed in the following table.

======================  ==========================================================
File                    Contents
======================  ==========================================================
nk_addr.vh              Address map, tile and bank geometry, pages and blocks
nk_noc.vh               Node coordinates, router ports, virtual channels, flit and header fields
nk_mem.vh               Memory operations, sizes, response status, requester codes
nk_cfg.vh               Configuration bus layout, register offsets, interrupt sources
nk_core.vh              Core control word, operand sources, trap causes, AMO codes
nk_vec.vh               Vector unit geometry
nk_lane.vh              Lane operation codes and issue fields
======================  ==========================================================

The register header for software is sw/include/nk_regs.h. It holds the same
addresses and offsets as Sections 3 to 5.

2 Top-level ports
=================

2.1 Port list
-------------

The ports of nk_cluster are listed in the following table. Every port is
synchronous to clk_i except clk_test_i and rst_ni.

=======================  =====  =====  ===================================================
Port                     Dir    Width  Description
=======================  =====  =====  ===================================================
clk_i                    in     1      Functional clock
clk_test_i               in     1      Stepped test clock from the clock controller
rst_ni                   in     1      Asynchronous reset, active low
m_axi_awid_o             out    6      AXI4 write address ID
m_axi_awaddr_o           out    40     Write address
m_axi_awlen_o            out    8      Burst length minus one (0 or 1)
m_axi_awsize_o           out    3      Always 5 (32 bytes)
m_axi_awburst_o          out    2      Always INCR (1)
m_axi_awlock_o           out    1      Always 0
m_axi_awcache_o          out    4      Always 4'b0011
m_axi_awprot_o           out    3      Always 3'b010
m_axi_awqos_o            out    4      Always 0
m_axi_awvalid_o          out    1
m_axi_awready_i          in     1
m_axi_wdata_o            out    256    Write data
m_axi_wstrb_o            out    32     Byte strobes
m_axi_wlast_o            out    1
m_axi_wvalid_o           out    1
m_axi_wready_i           in     1
m_axi_bid_i              in     6
m_axi_bresp_i            in     2
m_axi_bvalid_i           in     1
m_axi_bready_o           out    1
m_axi_arid_o             out    6
m_axi_araddr_o           out    40
m_axi_arlen_o            out    8      0 or 1
m_axi_arsize_o           out    3      Always 5
m_axi_arburst_o          out    2      Always INCR
m_axi_arlock_o           out    1      Always 0
m_axi_arcache_o          out    4      Always 4'b0011
m_axi_arprot_o           out    3      3'b010 for data, 3'b110 for instruction fetch
m_axi_arqos_o            out    4      Always 0
m_axi_arvalid_o          out    1
m_axi_arready_i          in     1
m_axi_rid_i              in     6
m_axi_rdata_i            in     256
m_axi_rresp_i            in     2
m_axi_rlast_i            in     1
m_axi_rvalid_i           in     1
m_axi_rready_o           out    1
s_axil_awaddr_i          in     16     Configuration write address (byte)
s_axil_awprot_i          in     3      Ignored
s_axil_awvalid_i         in     1
s_axil_awready_o         out    1
s_axil_wdata_i           in     32
s_axil_wstrb_i           in     4
s_axil_wvalid_i          in     1
s_axil_wready_o          out    1
s_axil_bresp_o           out    2
s_axil_bvalid_o          out    1
s_axil_bready_i          in     1
s_axil_araddr_i          in     16
s_axil_arprot_i          in     3      Ignored
s_axil_arvalid_i         in     1
s_axil_arready_o         out    1
s_axil_rdata_o           out    32
s_axil_rresp_o           out    2
s_axil_rvalid_o          out    1
s_axil_rready_i          in     1
clk_step_req_o           out    1      Test clock step request
clk_step_o               out    4      Requested step, 0 is nominal
clk_step_ack_i           in     1      Step acknowledge
temp_req_o               out    1      Temperature sample request
temp_valid_i             in     1      Sample valid, one cycle
temp_code_i              in     8      Temperature code
irq_o                    out    1      Cluster event and error interrupt, level
=======================  =====  =====  ===================================================

2.2 Port timing
---------------

Every output is driven from a flip-flop. Every input is sampled by the first
rank of flip-flops inside the cluster or, for the AXI ready signals, used in
at most one level of logic before a flip-flop. The synthesis constraints give
every input and output a maximum delay of 30% of the clock period (750 ps),
every input a minimum delay of 20 ps and every output a minimum delay of
-20 ps. The delays count from the clock at a flip-flop of the block, so the
SoC's flip-flops at these ports are taken to see the same clock insertion
delay. An integrator closes hold against the two minimum figures.

The AXI4 and AXI4-Lite ports follow the AMBA rules: a valid signal, once
asserted, stays asserted with its payload stable until the handshake. The
clock step and temperature handshakes are described in Section 13.6.

3 Address map
=============

Physical addresses are 40 bits wide. The regions are listed in the following
table. Every other address is a hole.

==================  ===============  ===============  ===========================================
Region              Base             Size             Target
==================  ===============  ===============  ===========================================
Cluster control     0x00_0200_0000   64 KiB           nk_part hart-visible registers (Section 5)
Tile memory         0x00_1000_0000   2 MiB            Tile t at base + t x 128 KiB
DRAM                0x00_8000_0000   to 2^40 - 1      nk_axi
==================  ===============  ===============  ===========================================

Inside a tile, byte address bits [2:0] select the byte in a 64-bit word, bits
[5:3] the bank and bits [16:6] the row of the bank. A naturally aligned
64-byte block therefore holds one word of each bank.

An access to a hole is an access fault detected at the tile port of the
requesting tile (Section 8.5). The following accesses are also access faults
there, because the targets cannot perform them: an LR, SC or AMO outside tile
memory, an instruction fetch from the cluster control region, and a vector
access to the cluster control region.

4 Configuration registers
=========================

4.1 Access
----------

The AXI4-Lite port reaches a 64 KiB space of 32-bit registers decoded by
nk_part. The offsets from 0x8000 up are forwarded to nk_lhm (Section 13).
Accesses use whole 32-bit words at word-aligned offsets, and the byte strobes
are honoured for read-write fields. Bits outside the listed fields read zero
and ignore writes. A write to a read-only register has no
effect and is answered OKAY. An access to an offset that is not listed is
answered SLVERR, reads returning zero. The port takes one transaction at a
time: the write address and write data are accepted in the same cycle, once
both are valid, and the response is given before the next address is
accepted. Reads and writes are served in the order their addresses are
accepted, a write before a read when both arrive together.

4.2 Register map
----------------

The registers outside the partition table are listed in the following table.

=========  =================  ====  ==========  ============================================================
Offset     Name               Type  Reset       Description
=========  =================  ====  ==========  ============================================================
0x0000     ID                 RO    0x4E4B0100  Block identifier
0x0004     STATUS             RO    0           Bit 0: a partition commit is in progress
0x0010     FETCH_EN           RW    0           Bit h starts hart h at its boot address (Section 11.3)
0x0014     PRESCALE           RW    0           Bits 31:0: mtime increments once every PRESCALE + 1 cycles
0x0018     MTIME_LO           RW    0           mtime bits 31:0
0x001C     MTIME_HI           RW    0           mtime bits 63:32
0x0020     IRQ_STATUS         W1C   0           Interrupt sources, Section 4.4
0x0024     IRQ_ENABLE         RW    0           Sources that drive irq_o
0x0028     SAFE_ENABLE        RW    0           Sources that drive the safety partition's external interrupt
0x0040     ERR_STATUS         RO    0           Bits 3:0: entries in the error log; bits 15:8: entries dropped (saturating)
0x0044     ERR_INFO           RO    0           Oldest entry: bits 1:0 kind, 5:2 operation, 10:6 source node, 12:11 partition
0x0048     ERR_ADDR_LO        RO    0           Oldest entry address bits 31:0
0x004C     ERR_ADDR_HI        RO    0           Oldest entry address bits 39:32
0x0050     ERR_POP            WO    -           Any write removes the oldest entry and clears the dropped count
0x0080+4g  BARRIER_MASK[g]    RW    0           Member harts of barrier group g (0 to 7), bit per hart
0x0100+8h  BOOT_ADDR_LO[h]    RW    0x80000000  Boot address of hart h, bits 31:0 (bits 1:0 read zero)
0x0104+8h  BOOT_ADDR_HI[h]    RW    0           Boot address of hart h, bits 39:32
0x8000     LHM control        -     -           nk_lhm control, status, lane map and history registers to 0x80FC
                                                (Section 13.2)
0x9000     REPO               RW    -           nk_lhm pattern repository, 512 words of 64 bits to 0x9FFC
                                                (Section 13.3)
0xA000     LANE_INFO          RO    -           nk_lhm lane records to 0xA1FC (Section 13.4)
=========  =================  ====  ==========  ============================================================

A write of MTIME_LO or MTIME_HI replaces that half of mtime in the cycle it is
accepted, after which mtime counts on from the new value. A write to
BARRIER_MASK[g] also clears the arrival set of group g.

4.3 Partition table
-------------------

The partition table has a shadow copy, written through this port, and an
active copy, which drives the configuration bus (Section 11.1). The shadow
registers are listed in the following table. The active copy is read at the
same offsets plus 0x1000 (from 0x2000), and is read-only there.

=================== =================== ====  ==========  ==================================================
Offset              Name                Type  Reset       Description
=================== =================== ====  ==========  ==================================================
0x1000              TILE_PART           RW    0           Bits 2t+1:2t: partition of tile t
0x1004              SAFETY_PART         RW    0           Bits 1:0: the safety partition
0x1008              COMMIT              WO    -           Bits 3:0: mask of partitions to commit
0x100C              COMMIT_STATUS       RO    0           Bit 0 busy, bits 7:4 mask of the last commit, bits 31:16 commits done
0x1100+0x100p+0x10w WIN_BASE[p][w]      RW    note 1      First 4 KiB page of window w of partition p, bits 27:0
0x1104+0x100p+0x10w WIN_LIMIT[p][w]     RW    note 1      Last 4 KiB page of the window (inclusive), bits 27:0
0x1108+0x100p+0x10w WIN_PERM[p][w]      RW    note 1      Bit 0 read, bit 1 write, bit 2 execute
0x1180+0x100p       WEIGHT[p]           RW    1           Bits 7:0: arbitration weight, 0 is treated as 1
0x1184+0x100p       MESH_RATE[p]        RW    0           Bits 15:0: NI refill in flits per cycle (8.8 fixed point); bit 31 enables the bucket (note 2)
0x1188+0x100p       MESH_BURST[p]       RW    0           Bits 15:0: NI bucket depth in flits
0x118C+0x100p       PORT_RATE[p]        RW    0           Bits 15:0: tile-port refill in bank words per cycle (8.8); bit 31 enables (note 2)
0x1190+0x100p       PORT_BURST[p]       RW    0           Bits 15:0: tile-port bucket depth in bank words
0x1194+0x100p       AXI_QUOTA[p]        RW    16          Bits 6:0: AXI IDs partition p may hold (1 to 64, note 2)
0x1198+0x100p       VC_LEVEL[p]         RW    0           Bit 0: VC level of partition p
=================== =================== ====  ==========  ==================================================

Note 1: at reset window 0 of partition 0 spans every page (base 0, limit
0xFFFFFFF) with read, write and execute permission. Every other window of every
partition has base 0, limit 0 and no permission, which disables it. The reset
values apply to both copies, so after reset every tile is in partition 0 with
open windows and no regulation.

Note 2: a write that would leave AXI_QUOTA at 0 stores 1, and a write that
would leave bit 31 of MESH_RATE or PORT_RATE set with bits 15:0 at 0 stores 1
in bits 15:0 (1/256 flit or bank word per cycle). The check applies to the
value after the byte strobes are merged, and the register reads back what was
stored. A zero quota or an enabled bucket that never refills would keep a
request waiting that only a commit could release, while the commit waits for
that request (Section 11.4). A partition that must not reach DRAM is kept out
by its windows, and a disabled bucket never delays a request.

A window matches an access when its permission field is not zero and the
access's page number (address bits 39:12) lies between base and limit
inclusive. Every access lies within one naturally aligned block of at most 64
bytes, so it lies within one page. An access is permitted when at least one
window of the partition matches it with the permission that the access needs:
read for READ and LR, write for WRITE and SC, read and write for an AMO, and
execute for FETCH. Windows of different partitions may overlap.

The stored AXI quotas, each at least 1, should add up to no more than 64, so
with four partitions no quota above 61 keeps the guarantee below. nk_axi
enforces each quota and the pool of 64 as two separate limits (Section 12),
so quotas that add up to more than 64 lose the guarantee that each partition
can reach its own quota.

4.4 Interrupt sources
---------------------

The bits of IRQ_STATUS, SAFE_ENABLE, IRQ_ENABLE and the hart-visible
SAFE_CAUSE register are listed in the following table.

===  ==============  ===========  =======================================================
Bit  Name            Kind         Set when
===  ==============  ===========  =======================================================
0    ERR             Level        The error log holds at least one entry
1    FENCED          Sticky       nk_lhm fenced a lane and the spare took over
2    EXHAUSTED       Sticky       A confirmed fail found no usable spare in the tile
3    HIST            Sticky       nk_lhm wrote history entries to the ring buffer
4    SPARE_BAD       Sticky       A confirmed fail of an unused spare marked it unusable
5    UNTESTED        Sticky       nk_lhm reported an untested lane while UT_IE was set, or
                                  UT_IE was set with a lane reported (Section 13.4)
===  ==============  ===========  =======================================================

A sticky bit is cleared by writing one to it in IRQ_STATUS or in the
hart-visible SAFE_CLEAR register. ERR clears when the error log is emptied
through ERR_POP. irq_o is the OR of IRQ_STATUS AND IRQ_ENABLE, registered. The
machine external interrupt of every hart of the safety partition is the OR of
IRQ_STATUS AND SAFE_ENABLE, and it is low for every other hart.

5 Hart-visible registers
========================

5.1 Register map
----------------

Harts reach the cluster control region with ordinary loads and stores, which
travel to nk_part as mesh packets. The registers are listed in the following
table, by offset from 0x00_0200_0000.

==============  ===============  ======  ====================================================
Offset          Name             Width   Description
==============  ===============  ======  ====================================================
0x0000+4h       MSIP[h]          32      Bit 0: machine software interrupt pending of hart h
0x4000+8h       MTIMECMP[h]      64      Timer compare of hart h, reset to all ones
0xBFF8          MTIME            64      The timer, read-only here
0xC000+4g       ARRIVE[g]        32      A write of any value is an arrival at barrier group g; reads zero
0xD000          SAFE_CAUSE       32      IRQ_STATUS, read-only here
0xD004          SAFE_CLEAR       32      Write one to clear a sticky bit of IRQ_STATUS
0xD008          HIST_RDPTR       32      History ring read pointer in entries (Section 13.10)
0xD00C          HIST_WRPTR       32      History ring write pointer in entries, read-only
==============  ===============  ======  ====================================================

32-bit registers are accessed with 4-byte loads and stores. 64-bit registers
are accessed with 8-byte accesses or with 4-byte accesses to either half. The
machine timer interrupt of hart h is pending while mtime is greater than or
equal to MTIMECMP[h], compared as unsigned numbers.

5.2 Access rules
----------------

The requesting hart is identified by the source node of the request packet,
and its partition by the active tile table in nk_part. The accesses that are
allowed are listed in the following table.

=================  =====================================================================
Register           Allowed accesses
=================  =====================================================================
MTIME              Read by every hart
MTIMECMP[h]        Read and write by hart h
MSIP[h]            Read and write by every hart of the partition of hart h
ARRIVE[g]          Write by a hart that is a member of group g
SAFE_CAUSE         Read by every hart of the safety partition
SAFE_CLEAR         Write by every hart of the safety partition
HIST_RDPTR         Read and write by every hart of the safety partition
HIST_WRPTR         Read by every hart of the safety partition
=================  =====================================================================

Every other access, including an access of the wrong size, an AMO, LR or SC,
an access from a node that is not a tile, and an access to an offset that is
not listed, reads as zero, has no effect, and is logged in the error log with
kind HART_REG (Section 11.5). It is answered normally, with status OK, so the
hart does not trap.

5.3 Barriers
------------

Each of the eight groups has a member mask (BARRIER_MASK) and an arrival set.
An allowed write to ARRIVE[g] adds the writing hart to the arrival set. When
the arrival set equals a member mask that is not zero, nk_part pulses the
barrier event line of every member for one cycle and clears the arrival set.
A second arrival of a hart that is already in the set has no effect. Software
is expected to execute FENCE before the arriving store. The barrier event sets
bit 16 of the hart's mip, which software clears with a CSR write.

6 Mesh
======

6.1 Nodes and routing
---------------------

Every node has a coordinate (x, y). X is coded in three bits as the column
plus one, so tile columns 0 to 3 are x = 1 to 4, the nk_axi ports are x = 0
and the east edge is x = 5. Y is the row, 0 to 3, in two bits. The nodes are
listed in the following table.

===============  ===========  ==================================
Node             x code       y
===============  ===========  ==================================
Tile (c, r)      c + 1        r
nk_axi row r     0            r
nk_part          5            0
nk_lhm           5            1
===============  ===========  ==================================

A router at column c, row r routes a head flit with destination (dx, dy) as
follows. Let cx be dx clamped to the range 1 to 4. If cx is greater than c + 1
the flit goes east, if it is smaller it goes west. Otherwise, if dy is greater
than r it goes south, if smaller north. Otherwise, if dx is 5 it goes east, if
dx is 0 it goes west, and else it goes to the local port. North is toward row
0, west toward column 0. Ports of the routers on the mesh boundary that lead
to no node are tied off and never chosen, because no destination lies behind
them. A tile sends every DRAM request to the nk_axi port of its own row, and
nk_lhm to the port of row 1.

6.2 Virtual channels
--------------------

Each link carries two virtual networks, requests (vnet 0) and responses
(vnet 1), with two VCs each. The VC of a flit is named by {vnet, vc}, two
bits. A packet uses the VC level of its partition (VC_LEVEL) on every link
from injection to ejection, and a response uses the VC level on which its
request arrived. A VC holds one packet at a time between its head and tail
flits on each link (wormhole switching).

Each VC of each router input, and of each network interface and edge node
input, has a four-flit buffer. Flow control is by credits: the sender keeps
one counter per VC, set to 4 when reset ends, decremented for every flit sent
and incremented for every credit returned. A receiver returns one credit when
a flit leaves its buffer. A counter never exceeds 4 and a flit is never sent
on a VC whose counter is zero.

6.3 Link signals
----------------

A link in one direction carries the signals listed in the following table.
The receiver of flits is the sender of credits.

=============  =====  =========  ===========================================
Signal         Width  Direction  Description
=============  =====  =========  ===========================================
flit_valid     1      forward    A flit is on the link this cycle
flit           143    forward    The flit, Section 6.4
credit_valid   1      backward   One credit is returned this cycle
credit_vc      2      backward   The VC {vnet, vc} of the returned credit
=============  =====  =========  ===========================================

There is no ready signal: a flit on the link is always taken into the
receiver's buffer. The link has one cycle of latency, and a router holds a
flit for two cycles (route and allocation, then switch traversal), so a hop
costs three cycles. One VC stream sustains one flit per cycle on a link.

6.4 Flit format
---------------

A flit is 143 bits: a 128-bit payload and a sideband. The fields are listed
in the following table.

==========  ========  ===================================================
Bits        Field     Description
==========  ========  ===================================================
127:0       payload   Header and data, Section 7
129:128     type      0 head, 1 body, 2 tail, 3 single
130         vnet      0 request, 1 response
131         vc        VC level
134:132     dst_x     Destination x code (head and single flits)
136:135     dst_y     Destination y (head and single flits)
142:137     age       Cycles spent waiting in router buffers, saturating at 63
==========  ========  ===================================================

The sender that forms a packet sets age to zero. Each router adds to the age
of a head or single flit the number of cycles it waited at the head of its
input VC before it won switch allocation, saturating at 63, and the
allocators favour the larger age (Section 6.5). Body and tail flits carry the
dst and age of their head unchanged, and the routers ignore them.

6.5 Router
----------

Each router has five ports (local, north, east, south, west; codes 0 to 4).
The first stage computes the route of a head flit and runs VC allocation and
switch allocation in parallel: switch allocation is speculative for a head
flit that has not yet been granted its output VC, and a speculative grant is
used only if the VC grant arrives in the same cycle. Both allocators are
separable and input first: each input picks one VC, the oldest by age, then
each output picks one input, the oldest by age; equal ages are broken by a
rotating priority. The second stage traverses the switch. A VC allocation
succeeds when the output VC of the same {vnet, vc} is free (its previous
packet's tail has left) and the output has a credit for it.

6.6 Router ports
----------------

One module, nk_rtr, serves every mesh position. Its coordinates are static
straps, and each link direction is a packed vector with port p (codes of
Section 6.5) in slice p. Its ports are listed in the following table.

========================  =====  =====  ===========================================================
Port                      Dir    Width  Description
========================  =====  =====  ===========================================================
clk_i                     in     1      Clock
rst_ni                    in     1      Asynchronous reset, active low
rtr_x_i                   in     3      x code of this router (column plus one, 1 to 4), static
rtr_y_i                   in     2      y of this router (row, 0 to 3), static
rtr_in_valid_i            in     5      flit_valid of the incoming link of port p, bit p
rtr_in_flit_i             in     5x143  flit of the incoming link of port p, bits 143p+142:143p
rtr_in_credit_valid_o     out    5      credit_valid returned on the incoming link of port p
rtr_in_credit_vc_o        out    5x2    credit_vc returned on the incoming link of port p, bits 2p+1:2p
rtr_out_valid_o           out    5      flit_valid of the outgoing link of port p
rtr_out_flit_o            out    5x143  flit of the outgoing link of port p
rtr_out_credit_valid_i    in     5      credit_valid received on the outgoing link of port p
rtr_out_credit_vc_i       in     5x2    credit_vc received on the outgoing link of port p
========================  =====  =====  ===========================================================

rtr_out_valid_o, rtr_out_flit_o, rtr_in_credit_valid_o and rtr_in_credit_vc_o
are driven from flip-flops. rtr_in_valid_i and rtr_in_flit_i are written into
the input buffers at the end of the cycle in which they are presented.
rtr_out_credit_valid_i and rtr_out_credit_vc_i are used by the allocators in
the cycle in which they are presented (Section 6.7). A port on the mesh
boundary that leads to no node is tied off at the tile or cluster level:
rtr_in_valid_i and rtr_out_credit_valid_i of that port are held low and its
outputs are left open. While rst_ni is low every output is low and no input
flit or credit is taken. A flit presented in the first cycle after the
release is accepted, and every credit counter starts at 4.

6.7 Router pipeline and credit loop
-----------------------------------

A flit on an input link in cycle c is written into its VC buffer at the end
of c. In cycle c+1 (stage 1) its VC and switch allocation take place, and a
flit that wins leaves the buffer. In cycle c+2 (stage 2) it crosses the
switch into the output flip-flop, and in cycle c+3 it is on the output link.
A router therefore adds exactly three cycles per router passed, measured from
link to link, and a packet from one node to another takes 3 x R cycles from
its head on the injection link to its head on the ejection link, where R is
the number of routers on its path.

The output route is computed when a flit is written into the buffer and is
stored with it, so stage 1 holds only the allocators. The payload of each
input is kept in sixteen 128-bit slots of flip-flops, four per VC, and each
slot is written through its own clock gate (nk_clk_gate) instead of an enable
on every bit. In stage 1 the slot at the front of the VC that the input stage
of switch allocation picked is read into a register for stage 2. The type,
destination and age are kept in flip-flops beside the slots.

The loop of one credit is listed in the following table, for a stream on one
VC with a receiver that moves every flit out of its buffer at once.

=====  =======================================================================
Cycle  Event
=====  =======================================================================
0      The flit wins switch allocation and the sender's counter is decremented
1      Switch traversal
2      The flit is on the link and is written into the receiver's buffer
3      The flit wins allocation in the receiver and leaves its buffer
4      The credit is on the link and the sender's allocators count it
=====  =======================================================================

The loop is four cycles, so four flits of buffer exactly cover it and one VC
sustains one flit per cycle. This holds only because a credit on the link is
counted in the cycle in which it arrives: the allocators see a VC as having a
credit when its counter is not zero or a credit for it is on the link. A
counter that took the credit first would make the loop five cycles, and one
VC would carry four flits in five cycles (80%). A receiver other than a
router (an NI or an edge node) keeps the full rate only if it returns the
credit of a flit at the latest in the second cycle after the flit was on its
link. Each cycle later lowers one VC to 4 / (4 + d) flits per cycle for a
delay of d cycles.

6.8 Allocation
--------------

Every input VC names exactly one output VC, the one with the same
{vnet, vc} on its route, so the input stage of VC allocation is the route
itself. Each of the 20 output VCs has an arbiter over the five inputs, among
the input VCs that hold a head or single flit at their front, are not yet
allocated, and find the output VC free with a credit. Switch allocation runs
in parallel. Each input first picks one of its VCs, then each output picks
one input. An allocated VC requests with its packet's route when the output
VC has a credit, and an unallocated head or single flit requests
speculatively under the same conditions as its VC request. A speculative
switch grant moves the flit only if the same flit wins its VC in the same
cycle. Otherwise the switch slot stays idle, and a flit that won only its
VC requests without speculation from the next cycle on.

Every arbiter picks the largest age and breaks equal ages with a rotating
pointer. The requester at the pointer wins a tie, and the pointer moves to
the requester after the winner whenever a grant is used. Arbiters that see
the same requesters share one set of age comparisons: the five output VCs of
one {vnet, vc}, and the five outputs of switch allocation. The input stage
uses the age of the flit at the front of each VC. For a head or single flit
this is its age field, which grows by one, saturating at 63, in every cycle
it spends at the front without winning the switch, and which it carries out
of the router. Body and tail flits keep their age field unchanged and compete
with their packet's age, which is the age of the head when it left plus the
cycles that the packet's later flits have waited at the front.

An output VC becomes free when the tail or single flit that holds it wins
the switch, so the next packet's head may be allocated in the following
cycle and follow the tail without a gap. An input VC releases its packet's
route at the same moment.

A flit that arrives on a VC whose buffer is full breaks the credit protocol
of the sender. The router drops it so that its buffer pointers stay
consistent, and the bound checkers report it.

Allocation is starvation-free within the following bounds, counted in the
cycles in which the flit could use what it waits for.

* A head or single flit whose output VC is free with a credit loses VC
  allocation at most 67 times: at most 63 times while its age saturates and
  at most four times at age 63, because the arbiter of that output VC sees
  every waiting head in every cycle in which it grants and moves its pointer
  past each winner.
* An allocated flit waits at most 655 cycles in which its output VC has a
  credit before it wins the switch: at most 63 while its age saturates, then
  at most 592 at age 63.

The VC bound is proved by make formal-rtr. The switch bound is composed
from properties that it proves, as Nootka-MC Verification, Section 3.3 shows.
Both are checked in simulation by make test-rtr.

7 Packets
=========

7.1 Header
----------

Bits 63:0 of a head or single flit hold the header. The fields are listed in
the following table.

=======  ==========  ==================================================================
Bits     Field       Description
=======  ==========  ==================================================================
3:0      op          Request: operation of Section 7.2. Response: 0 DATA, 1 ACK
6:4      size        log2 of the access size in bytes (0 to 6)
8:7      part        Partition of the requester
12:9     tag         Tracker entry of the requester, echoed in the response
15:13    src_x       x code of the sending node
17:16    src_y       y of the sending node
57:18    addr        Request: byte address, naturally aligned to the size
19:18    status      Response: 0 OK, 1 ACCESS, 2 BUS
63:58    -           Zero (requests); bits 63:20 are zero in responses
=======  ==========  ==================================================================

7.2 Operations
--------------

The operation codes are shared by request packets, the tile port and the home
bank requests. They are listed in the following table.

====  ========  =====================================================================
Code  Name      Meaning
====  ========  =====================================================================
0     READ      Read size bytes
1     FETCH     Instruction read of a 64-byte line, needs execute permission
2     WRITE     Write the enabled bytes of size bytes
3     LR        Load reserved, size 2 or 3
4     SC        Store conditional, size 2 or 3
5     AMOSWAP   size 2 or 3, as are every AMO below
6     AMOADD
7     AMOXOR
8     AMOAND
9     AMOOR
10    AMOMIN
11    AMOMAX
12    AMOMINU
13    AMOMAXU
====  ========  =====================================================================

Codes 14 and 15 are reserved. A home that receives one answers with status
ACCESS and logs a WINDOW error.

7.3 Data placement and packet lengths
-------------------------------------

For an access of at most 8 bytes, the single flit holds the header in bits
63:0 and one 64-bit word in bits 127:64, with every byte at its position in
the naturally aligned word (byte address bits 2:0). The bytes written by a
WRITE of at most 8 bytes are exactly the addressed ones. An AMO or SC carries
its operand the same way. For 16, 32 and 64 bytes, a WRITE has a head flit
with the header in bits 63:0 and a byte enable mask in bits 127:64 (bit i
enables byte i of the access), followed by one data flit per 16 bytes, in
address order, the last being the tail. A DATA response of 16 to 64 bytes is
a head flit with the header and bits 127:64 zero, followed by the data flits
in the same way.

A response to a read, LR or AMO carries the old memory data in the same byte
positions as its request. A response to SC carries the result in bit 0 of the
data word (0 success, 1 failure) and zeros elsewhere. A WRITE is answered with
an ACK. A response with status ACCESS or BUS has the length it would have had
with status OK, and its data is zero.

The number of flits of each packet is listed in the following table.

======================================  =================  ====================
Packet                                  Size               Flits
======================================  =================  ====================
READ, FETCH, LR request                 any                1
WRITE, SC, AMO request                  1 to 8 bytes       1
WRITE request                           16, 32, 64 bytes   2, 3, 5
DATA response                           1 to 8 bytes       1
DATA response                           16, 32, 64 bytes   2, 3, 5
ACK response                            any                1
======================================  =================  ====================

8 Tile port
===========

8.1 Structure
-------------

nk_smem owns the tile port. It takes requests from three requesters in its
tile: the core's data port, the core's instruction refill port and nk_vlsu.
For each request it checks the tile's partition windows and the address map,
and then sends the request to the local banks or, through one request channel,
to the NI. A blocked request is answered at once with a fault and never
leaves the tile, and memory is unchanged.

The check uses the windows of the partition that the active table gives to
the tile. An access is blocked when its address is a hole, when it is one of
the operations that Section 3 lists as faults, or when no window permits it
(Section 4.3). Local means the tile memory of the tile itself. Every other
permitted address is remote: another tile, the cluster control region or DRAM.

All request channels use valid and ready. Valid does not depend on ready,
and a request that is not taken stays on the channel unchanged until the
handshake. Every ready depends only on state inside nk_smem, never on the
valid or the fields of its own port, and for a request bound for the NI on
tpreq_ready_i. The fault output is valid in the cycle of the handshake and
depends only on the request fields and on the configuration bus. Response
channels have no ready: the requester always accepts a response.

The core data port and the nk_vlsu local port take a request into a request
register at the handshake. The register competes for the banks (or the NI
channel) and is granted in a later cycle. The ready of the core data port is
high while its register is empty or is granted in that cycle. The nk_vlsu
local port has a second register behind the first, and vlreq_ready_o comes
from a flip-flop. It is high in a cycle exactly when at most one request of
that port was waiting in its registers at the end of the cycle before. A
request taken while the first register stays full waits in the second and
moves up when the first is granted, so the port takes one request per cycle
as long as its requests are granted one per cycle. The refill port and the
nk_vlsu remote port keep no copy. Their request is decoded into a register in
the cycle it appears, and the handshake is the cycle in which that decoded
request is granted or sent, at the earliest one cycle after the request
appears. A remote vector request therefore takes at most one handshake every
two cycles.

8.2 Core data port
------------------

The signals of the core's data port are listed in the following table, from
the core's side.

===============  =====  ====  ==================================================================
Signal           Width  Dir   Description
===============  =====  ====  ==================================================================
dreq_valid_o     1      out   Request valid
dreq_ready_i     1      in    Request accepted (with dreq_valid_o)
dreq_op_o        4      out   READ, WRITE, LR, SC or an AMO
dreq_size_o      3      out   0 to 3
dreq_addr_o      40     out   Byte address, naturally aligned to the size
dreq_wdata_o     64     out   Store or AMO data in byte lanes
dreq_id_o        2      out   Load table entry, used for every operation except WRITE
dreq_check_o     1      out   Check only: the request is checked and neither performed nor answered
dreq_fault_i     1      in    With the handshake: the request is blocked
drsp_valid_i     1      in    Response valid
drsp_store_i     1      in    The response is the acknowledgment of a WRITE
drsp_id_i        2      in    Load table entry of a load, LR, SC or AMO response
drsp_data_i      64     in    Read data in byte lanes (SC: bit 0)
drsp_err_i       1      in    Error response from the home or from nk_axi: data is zero
dgrant_i         1      in    A local load (READ) of the core is granted by its bank now
dgrant_id_i      2      in    With dgrant_i: the load table entry of that load
===============  =====  ====  ==================================================================

A local request is answered exactly two cycles after the bank grants it,
loads, LR, SC, AMOs and writes alike. The grant comes at the earliest in the
cycle after the handshake, so a local request is answered at the earliest
three cycles after its handshake (cycle t + 3 for a handshake in cycle t).
The core learns the grant of a local load from dgrant_i, two cycles ahead
of its data, and lets a consumer of the load through on that promise.
Local requests are answered in the order of their handshakes. A remote
request is answered at any later time, and responses to different requests
may come in any order. A blocked request gets no response.
At most one response is given per cycle. A local response always goes out in
its cycle, and a remote response waits for a cycle without one.

An SC that fails in the core, because the core holds no reservation for its
address, is still presented with dreq_check_o high, because its access faults
come before its result. The tile port takes such a request at once, with
dreq_fault_i giving the outcome of the checks, and it reaches no bank and no
NI, costs no token and gets no response.

8.3 Instruction refill port
---------------------------

The refill port carries 64-byte line reads. Its signals are listed in the
following table, from the core's side.

===============  =====  ====  =============================================================
Signal           Width  Dir   Description
===============  =====  ====  =============================================================
ireq_valid_o     1      out   Refill request valid
ireq_ready_i     1      in    Request accepted
ireq_addr_o      40     out   Line address, 64-byte aligned
ireq_fault_i     1      in    With the handshake: no execute permission, a hole or the control region
irsp_valid_i     1      in    One beat of the line
irsp_beat_i      2      in    Beat number, 0 to 3, in order
irsp_data_i      128    in    Bytes 16 x beat to 16 x beat + 15 of the line
irsp_err_i       1      in    Error response: data is zero, the same on every beat
===============  =====  ====  =============================================================

The core has at most one refill outstanding. The four beats come in order,
not necessarily in consecutive cycles. A local line takes all eight banks in
the handshake cycle, and its beats come in cycles t + 2 to t + 5. The
handshake comes at the earliest one cycle after the request appears.

8.4 Vector ports
----------------

nk_vlsu has a local port, which reaches only the tile's own memory, and a
remote port. nk_vlsu decides which to use from the address map, and a local
port request to a remote address is blocked by the tile port like a window
fault.

The local port moves up to eight consecutive 64-bit words, one per bank, in
one handshake. Its signals are listed in the following table, from the side
of nk_vlsu.

================  =====  ====  ==============================================================
Signal            Width  Dir   Description
================  =====  ====  ==============================================================
vlreq_valid_o     1      out   Request valid
vlreq_ready_i     1      in    Request accepted into the request register
vlreq_we_o        1      out   Write
vlreq_addr_o      40     out   Address of the first word, 8-byte aligned
vlreq_count_o     4      out   Number of consecutive words, 1 to 8
vlreq_mask_o      64     out   Byte enables, bits 8k+7:8k for word k
vlreq_wdata_o     512    out   Word k in bits 64k+63:64k
vlreq_tag_o       45     out   Value of nk_vlsu's own, returned with the grant
vlreq_fault_i     1      in    With the handshake: blocked
vlgrant_i         1      in    The oldest request taken and not yet granted is granted now
vlgrant_tag_i     45     in    With vlgrant_i: vlreq_tag_o of that request
vlrsp_valid_i     1      in    Read data, two cycles after the grant of a read, in request order
vlrsp_data_i      512    in    Word k in bits 64k+63:64k
================  =====  ====  ==============================================================

The words of one request are granted together or not at all, at the
earliest in the cycle after the handshake, so read data comes at the earliest
three cycles after the handshake. Reads are answered in the order of their
handshakes, one vlrsp_valid_i pulse per read. A word whose
mask is all ones is written directly. A word with a partial mask is a
read-modify-write in its bank. A written word whose mask is zero is not
accessed at all: it takes no bank cycle, clears no reservation and gives no
bank trace entry. A read returns whole words, and the mask of a read is
ignored.

The remote port carries aligned requests of 8, 16, 32 or 64 bytes, or a single
element of 1 to 8 bytes. Its signals are listed in the following table, from
the side of nk_vlsu.

================  =====  ====  ==============================================================
Signal            Width  Dir   Description
================  =====  ====  ==============================================================
vrreq_valid_o     1      out   Request valid
vrreq_ready_i     1      in    Request accepted
vrreq_op_o        4      out   READ or WRITE
vrreq_size_o      3      out   0 to 6
vrreq_addr_o      40     out   Byte address, naturally aligned to the size
vrreq_mask_o      64     out   Byte enables in block lanes (byte i of the 64-byte block)
vrreq_wdata_o     512    out   Write data in block lanes
vrreq_id_o        4      out   Request identifier of nk_vlsu
vrreq_fault_i     1      in    With the handshake: blocked
vrrsp_valid_i     1      in    One response beat
vrrsp_id_i        4      in    Identifier of the request
vrrsp_store_i     1      in    The response is the acknowledgment of a WRITE (one beat)
vrrsp_beat_i      2      in    Beat number; beat b holds bytes 16b to 16b+15 of the 64-byte block
vrrsp_last_i      1      in    Last beat of the response
vrrsp_data_i      128    in    Data in block lanes of the beat
vrrsp_err_i       1      in    Error response: data is zero
================  =====  ====  ==============================================================

The beats of one response come in address order and cover exactly the bytes
of the request (one beat for 16 bytes or fewer). Responses to different
identifiers come in any order. For a request of 8 bytes or fewer, the data is
in the beat that holds its bytes, in block lanes.

nk_vlsu keeps at most four block reads (identifiers 0 to 3), four element
reads of a strided or indexed access (identifiers 4 to 7) and seven writes
(identifiers 8 to 15) outstanding on the remote port. Block reads are taken
from one four-block buffer in a sequence that runs on from one unit-stride
load to the next. Once the current remote load has sent every block read,
the block reads of the next checked remote load follow at once, while no
store and no strided or indexed access is in execution. A hart therefore
keeps a block read waiting at its NI for as long as it has remote loads
queued and a free block. Four blocks hold the fastest rate of Section 11.8
(0.031 reads a cycle for one hart of partition 0) over a round trip of up
to 128 cycles from request to last beat. The worst DRAM read that make svc
measures, from the instruction before the load to the end of a reduction
over the block, takes 138 cycles, so a hart whose reads all took that long
would offer slightly less than that rate.

The local port also carries the element requests of strided and indexed
accesses to the tile's own memory (Section 10.9), one word each, with the
element's bytes enabled.

8.5 Fault outcome
-----------------

A blocked core load, LR or AMO raises a load or store/AMO access fault at the
core's commit stage with mtval holding the address. A blocked store does the
same. A blocked refill raises an instruction access fault when the core
reaches the faulting instruction.

A blocked element request of a strided, indexed or deferred access (Section
10.9) is reported precisely. The core still holds the instruction at WB,
because nk_vlsu gives its check result only after the last element request
has been answered. The blocked element is the first faulting element: it
and every later element are not accessed, the result carries a load access
fault (5) or store/AMO access fault (7) with mtval holding the element's
address, and vstart is set to its index. A group request of a unit-stride
access, local or remote, lies in a range that the element check passed
whole against the same windows, so the tile port never blocks it. A bound
assertion checks this, and the tile port's answer to such a request is not
otherwise used.

8.6 Tile port regulator
-----------------------

The tile port has one token bucket for the tile's own partition, set by
PORT_RATE and PORT_BURST of that partition. Each local request costs one
token per bank word it occupies (a local line refill costs eight, a vector
request its word count, a scalar access one). A request waits in its request
register until the bucket holds at least its cost. The bucket refills by
PORT_RATE every cycle up to PORT_BURST, or up to PORT_BURST plus eight while
a local request waits, so the tokens earned during a wait for a bank are
kept. Remote requests are regulated
at the NI (Section 9.4) and cost no tile-port tokens. A bucket whose enable bit
is clear never holds a request.

8.7 Tile memory ports
---------------------

nk_smem is one module per tile. Besides the channels of Sections 8.2 to 8.4,
9.1, 9.3 and 17.2, it has the ports listed in the following table. The home
signals are flat vectors with partition p in slice p, as in the NI.

==================  =========  ====  =====================================================
Port                Width      Dir   Description
==================  =========  ====  =====================================================
clk_i               1          in    Clock
rst_ni              1          in    Asynchronous reset, active low
cfg_i               2250       in    Configuration bus (Section 11.1), registered once
tile_id_i           4          in    Tile number, static
hreq_*, hrsp_*      Sec. 9.3   -     Partition p in bits [w(p+1)-1:wp] of each vector
trc_bank_*          Sec. 17.2  out   Bank b in slice b, trc_bank_src_o included
tport_idle_o        1          out   No request waits in a tile-port request register (11.4)
==================  =========  ====  =====================================================

Every port of Sections 8.2 to 8.4 keeps its name with the direction suffix
seen from nk_smem (dreq_valid_i, dreq_ready_o, drsp_valid_o and so on), and
the NI channels keep the names of Section 9 with the suffixes turned round
(tpreq_valid_o, tprsp_ready_o, hreq_valid_i, hrsp_space_i, hrsp_valid_o).

8.8 Bank pipeline
-----------------

Each of the eight banks is one 2048 x 64 single-port RAM (two 2048x39
macros) with one pipeline. An access granted in cycle t moves through the
stages listed in the following table.

=====  ==========  ==========================================================================
Cycle  Stage       Action
=====  ==========  ==========================================================================
t      Grant       The arbiter picks the request, the RAM is read, or written for a whole-word
                   write
t+1    Modify      Read data arrives; SC and reservation updates; merge or AMO result
t+2    Write back  A read-modify-write writes the RAM; the response and the bank trace are
                   given from flip-flops
=====  ==========  ==========================================================================

A narrow write, a partial vector or home word, an AMO and an SC are
read-modify-writes. A failed SC does not write back and leaves the port
free in t+2. Two rules keep the order of grants without any forwarding:

* no access to a bank is granted in a cycle in which that bank writes back,
  and
* no access to a word is granted while a read-modify-write of the same word
  is in its modify stage.

A request to a word that follows a read-modify-write of that word is
therefore granted three cycles after it at the earliest. Every reservation
update is made in the modify stage, in grant order. An LR from a requester
that is not a hart reserves nothing, and an SC from one fails. Every SC clears
its own hart's reservation in the bank, whether it succeeds or not, so an SC
to a word the hart did not reserve last also drops the reservation it held.
A read, LR or refill returns the word before the access. A write returns a
zero word, and an SC returns its result in bit 0 of its word lane.

For a whole-word write the bank does not read the RAM, so trc_bank_rdata_o
is zero for it. A written word whose byte mask is zero (nk_vlsu local port,
or a home WRITE of 16 to 64 bytes) is not accessed at all: it takes no bank
cycle, clears no reservation, costs no token and has no trace entry.

8.9 Bank arbitration
--------------------

One arbiter serves all eight banks. It has seven sources: the core data
port, the refill port, the nk_vlsu local port and one home queue per
partition. A request is granted in one cycle with all its words or not at
all, so a refill takes all eight banks and a home request of 16, 32 or 64
bytes takes two, four or eight. Each cycle the sources are visited in a
priority order. The first valid source of the order is granted unless one of
its banks is held by the two rules of Section 8.8, and while it waits for
them no other source is granted. No new read-modify-write can then renew
the hazard, so the wait ends within two cycles even when another source
becomes first meanwhile. Once the first source is granted, each later
source is granted when none of its banks is taken by an earlier grant of the
cycle or held. The eight banks share one AMO unit in their modify stage, so
a later source with an AMO is not granted in a cycle in which an AMO has
already been granted.

The order starts at the current partition of a deficit round robin and goes
round the partitions. The tile's own partition brings its four sources (core,
refill, nk_vlsu and its own home queue) in a rotation that moves past the
first of them each time that one is granted. A grant is charged to the
current partition only, in bank cycles: one per word, two per
read-modify-write word, and one for a grant that reaches no word (a vector
or home write whose every word has a zero mask). The charge is made in the
cycle after the grant. A partition that becomes current is credited
16 x WEIGHT bank cycles, minus any overdraw carried from its last turn (kept
up to 255). The turn passes on when the partition has nothing waiting, or
in a cycle in which its first source is granted while the credit, before
the charges of that cycle, is no larger than that grant's cost. So every
turn grants its first request, and a turn never waits out a hazard after its
credit is gone. What the grants of the last cycle cost beyond the remaining
credit is carried as overdraw. A local request is a source only while the
tile-port bucket can pay for it. A home request is a source only while
hrsp_space_i of its partition is high in this cycle and was high in the
last. The arbiter sees the registered copy of hrsp_space_i, which keeps the
port off its grant path, so it can grant a home request in the cycle in
which its space goes low, normally the cycle after a grant that took the
last response entry. Such a grant is withdrawn: hreq_ready_o stays low, the
request stays at the head of its queue, its banks are not accessed and no
response is given, but the grant is charged and counts in the turn like any
other. The banks it would have taken are not offered to later sources in
that cycle.

A request that is a source and stays one waits at most

   B = 192 x (W(0) + W(1) + W(2) + W(3)) cycles

before it is granted, where W(p) is WEIGHT of partition p with 0 read as 1.
B is 768 cycles with every weight 1 and 195,840 cycles with every weight
255. The bound holds for every weight value of the register, with other
sources that stop and start being sources meanwhile and with any operation
in any source. It is made up as follows.

* A turn of partition p grants its first source at most 16 x W(p) times,
  because every grant costs at least one bank cycle against a credit of at
  most 16 x W(p).
* The first source waits at most two cycles in a row for the rules of
  Section 8.8, so a turn lasts at most 48 x W(p) cycles.
* The own partition's rotation reaches any of its four sources within four
  of its turns, so a waiting request overlaps at most four turns of each
  partition, and B = 4 x sum over p of 48 x W(p).

The bound is proved by make formal-smem (Nootka-MC Verification, Section
3.5) and checked in simulation by make test-smem.

8.10 Tile port decisions
------------------------

The tile port applies the following rules, which Sections 3 and 8 leave
open.

* A local nk_vlsu request whose words cross a 4 KiB page is checked against
  the windows at its first and at its last word. A count of 0 or above 8 is
  a fault.
* The remote vector port sends every permitted request to the NI, an address
  in the tile's own memory included, which then returns through the local
  router port.
* A core data request with an operation other than READ, WRITE, LR, SC or an
  AMO is a fault, and so is a refill of the cluster control region.
* The three remote-bound requesters share the NI channel in round robin.
  Once offered, a request stays on the channel until the NI takes it.
* For a remote core request the tile port places the data and byte mask in
  block lanes, and it takes the 64-bit word of a response beat from the half
  that address bit 3 of the request selects. A refill is sent as FETCH of
  64 bytes with a zero mask.
* Each local request is checked against the bucket level at the start of
  the cycle. Requests granted together may take the level below zero by up to
  16 words, which later requests wait out. While the enable bit is clear the
  bucket is held full and charges nothing.
* While the core data register and an nk_vlsu local register both hold a
  local request, only the one taken first competes for the banks, so a
  scalar load after a vector store, or a vector store after a scalar load,
  is performed in that order. When both are taken in the same cycle, the
  vector request counts as the older one. The two nk_vlsu local registers
  are granted in the order they were taken, and a core request taken
  between them is granted after the first and before the second.
* Ready is low in the first cycle after the release of reset. A core or
  vector local request presented then is taken one cycle later and answered
  three cycles after that.

8.11 Home side decisions
------------------------

A home request is answered with status ACCESS, without touching memory, when
its address is not in this tile's memory, when no window of its partition
permits it, when its operation is 14 or 15, or when it is an LR, SC or AMO of
a size other than 4 or 8 bytes. Such a request is taken as soon as
hrsp_space_i of its partition is high and is answered in t+2 like a granted
one. For a WRITE, SC or AMO of 8 bytes or fewer the byte mask is taken from
the size and the address, and hreq_mask_i is not used. For 16 to 64 bytes
the mask of each word comes from hreq_mask_i. In hrsp_data_o the lanes of
words that were not accessed are zero, and so is every lane of an ACCESS
response.

8.12 Reset
----------

A reset clears every reservation, the arbiter state, the bucket and the
response pipelines. A read-modify-write whose write back has not happened
when rst_ni falls is lost whole, so its word keeps the value it had before
that access. Every other access granted before the reset is complete.

9 Network interface
===================

9.1 Requests from the tile port
-------------------------------

The tile port hands every permitted remote request to the NI on one channel.
Its signals are listed in the following table, from the side of the NI.

=================  =====  ====  ============================================================
Signal             Width  Dir   Description
=================  =====  ====  ============================================================
tpreq_valid_i      1      in    Request valid
tpreq_ready_o      1      out   Request accepted
tpreq_src_i        2      in    Requester: 0 core data, 1 refill, 2 nk_vlsu
tpreq_id_i         4      in    Requester's identifier (load table entry, or vector id)
tpreq_op_i         4      in    Operation
tpreq_size_i       3      in    Size
tpreq_addr_i       40     in    Address
tpreq_mask_i       64     in    Byte enables in block lanes
tpreq_wdata_i      512    in    Write data in block lanes
tprsp_valid_o      1      out   Response beat valid
tprsp_ready_i      1      in    Beat taken by the tile port
tprsp_src_o        2      out   Requester
tprsp_id_o         4      out   Requester's identifier
tprsp_store_o      1      out   Acknowledgment of a WRITE
tprsp_beat_o       2      out   Beat number in the 64-byte block
tprsp_last_o       1      out   Last beat of the response
tprsp_data_o       128    out   Data of the beat in block lanes
tprsp_err_o        1      out   Status was ACCESS or BUS
=================  =====  ====  ============================================================

The NI accepts a request only when it can allocate a tracker entry and
reserve space for the whole response in its response buffer. It has 16
tracker entries shared by all three requesters. The NI injects requests in
the order it accepts them. The destination is the home tile for tile memory,
nk_part for the cluster control region, and the nk_axi port of the tile's row
for DRAM. The partition field and the VC level come from the active table for
the tile.

9.2 Router port
---------------

The NI connects to the router's local port with one link in each direction
(Section 6.3). It keeps four credit counters for the router's local input
buffers and has its own four-flit buffer per VC for ejected flits, for which
it returns credits. Flits of the response vnet are moved at once from the
ejection buffer into the reserved response buffer, so the response vnet never
stalls at an NI. Flits of the request vnet go to the home queues (Section
9.3).

9.3 Home side
-------------

Request packets addressed to the tile's memory are sorted into one queue per
partition by their partition field. The head of each queue is offered to the
bank arbiters of nk_smem. The signals between the NI and nk_smem are listed in
the following table, from the side of the NI, with one set per partition p.

==================  =====  ====  ===========================================================
Signal              Width  Dir   Description
==================  =====  ====  ===========================================================
hreq_valid_o[p]     1      out   The queue of partition p has a request
hreq_ready_i[p]     1      in    nk_smem granted it in this cycle
hreq_op_o[p]        4      out   Operation
hreq_size_o[p]      3      out   Size
hreq_addr_o[p]      40     out   Address
hreq_mask_o[p]      64     out   Byte enables in block lanes
hreq_wdata_o[p]     512    out   Write data in block lanes
hreq_hart_o[p]      4      out   Hart ID of the requester (for LR/SC reservations)
hreq_is_hart_o[p]   1      out   The requester is a tile (a hart)
hrsp_space_o[p]     1      out   The response queue of partition p can take one more response
hrsp_valid_i[p]     1      in    Response, exactly two cycles after the grant
hrsp_status_i[p]    2      in    OK or ACCESS
hrsp_data_i[p]      512    in    Read data in block lanes
hnext_valid_o[p]    1      out   The entry behind the head is complete and is not operation 14 or 15
hnext_op_o[p]       4      out   Operation of that entry
hnext_size_o[p]     3      out   Size of that entry
hnext_addr_o[p]     40     out   Address of that entry
hnext_mask_o[p]     64     out   Byte enables of that entry
==================  =====  ====  ===========================================================

The head stays unchanged until it is granted. nk_smem registers the decode
of the head, so a head is granted at the earliest one cycle after it
appears. In the cycle of a grant it registers the decode of the entry behind
the head instead, which becomes the head in the next cycle, so one queue can
be granted in every cycle. hreq_ready_i[p] depends only on state inside
nk_smem and on hrsp_space_o[p].

nk_smem grants the request of partition p only while hrsp_space_o[p] is high,
repeats the window check for partition p (Section 4.3), and for a blocked
request changes no memory and answers status ACCESS. Each bank serves one
access per cycle and the bank of a word is its word lane, so responses with
status OK that arrive in the same cycle never share a word lane. The NI relies
on this when it stores them (Section 9.9), and a bound checker of the NI
reports a violation. The NI builds the response packet and queues it in the
response queue of partition p. It injects responses from the four queues with
a deficit round robin over flits, weighted by WEIGHT. An ACCESS response is
also reported to nk_part as a WINDOW error (Section 11.5).

9.4 NI regulator
----------------

The NI has one token bucket per partition, set by MESH_RATE and MESH_BURST.
A request of the tile's partition costs its own flits plus the flits of its
response (Section 7.3) and waits at the head of the request channel until the
bucket of its partition holds that many tokens. Requests behind it keep their
order. A bucket whose enable bit is clear never holds a request. The bucket
refills by its rate every cycle, up to its burst.

9.5 NI ports
------------

nk_ni is one module per tile, split into nk_ni_req (issue queue, regulator,
packetizer), nk_ni_rsp (tracker, response buffer, delivery), nk_ni_home
(ejection buffers and partition request queues) and nk_ni_hrsp (response
queues, response RAM, weighted injection and error reports). Its ports are
listed in the following table. The home signals are flat vectors with
partition p in slice p, as in Section 9.3. cfg_i is registered once inside the
NI.

======================  =========  ====  ===============================================
Port                    Width      Dir   Description
======================  =========  ====  ===============================================
clk_i                   1          in    Clock
rst_ni                  1          in    Asynchronous reset, active low
cfg_i                   2250       in    Configuration bus (Section 11.1)
tile_id_i               4          in    Tile number, static
tpreq_valid_i           1          in    Section 9.1
tpreq_ready_o           1          out
tpreq_src_i             2          in
tpreq_id_i              4          in
tpreq_op_i              4          in
tpreq_size_i            3          in
tpreq_addr_i            40         in
tpreq_mask_i            64         in
tpreq_wdata_i           512        in
tprsp_valid_o           1          out
tprsp_ready_i           1          in
tprsp_src_o             2          out
tprsp_id_o              4          out
tprsp_store_o           1          out
tprsp_beat_o            2          out
tprsp_last_o            1          out
tprsp_data_o            128        out
tprsp_err_o             1          out
lnk_out_valid_o         1          out   Flit to the router's local input (Section 6.3)
lnk_out_flit_o          143        out
lnk_out_credit_valid_i  1          in    Credit from the router's local input
lnk_out_credit_vc_i     2          in
lnk_in_valid_i          1          in    Flit from the router's local output
lnk_in_flit_i           143        in
lnk_in_credit_valid_o   1          out   Credit for the NI's ejection buffers
lnk_in_credit_vc_o      2          out
hreq_valid_o            4          out   Section 9.3
hreq_ready_i            4          in
hreq_op_o               4 x 4      out
hreq_size_o             4 x 3      out
hreq_addr_o             4 x 40     out
hreq_mask_o             4 x 64     out
hreq_wdata_o            4 x 512    out
hreq_hart_o             4 x 4      out
hreq_is_hart_o          4          out
hrsp_space_o            4          out
hrsp_valid_i            4          in
hrsp_status_i           4 x 2      in
hrsp_data_i             4 x 512    in
err_valid_o             1          out   Section 11.5
err_ready_i             1          in
err_kind_o              2          out
err_op_o                4          out
err_node_o              5          out
err_part_o              2          out
err_addr_o              40         out
idle_o                  1          out   No tracker entry is in use
======================  =========  ====  ===============================================

The tile forms held from idle_o together with the core and nk_vlsu conditions
(Section 11.4). lnk_out_valid_o, lnk_out_flit_o, lnk_in_credit_valid_o,
lnk_in_credit_vc_o and the err outputs come from flip-flops.

9.6 Request path
----------------

A request is accepted when a tracker entry is free and the two-entry issue
queue has room. The handshake allocates the lowest free tracker entry, whose
number becomes the packet's tag. The issue queue sends its head as a packet
one flit per cycle, so requests leave in the order they were accepted. The
head flit waits for the regulator (Section 9.10) and every flit waits for a
credit of its VC at the router's local input. tpreq_ready_o is low while
rst_ni is low and in the first cycle after it rises.

The packet follows Section 7. The partition field and the VC level are those
of the tile's partition in the registered configuration bus. The destination
is decoded from the address as follows:

* tile memory (0x00_1000_0000 to 0x00_101F_FFFF): the home tile, address bits
  20:17, at x code (tile mod 4) + 1 and y = tile / 4,
* the cluster control region: nk_part at (5, 0),
* every other address: the nk_axi port of the tile's own row, (0, row).

The tile port never hands the NI a hole or a local address. For an access of
8 bytes or fewer the single flit carries the 64-bit word of tpreq_wdata_i that
holds the access (address bits 5:3), and tpreq_mask_i is ignored, because such
a WRITE writes exactly its addressed bytes. nk_vlsu must therefore send a
partially masked 8-byte group as single-element requests. A WRITE of 16 bytes
or more carries bits a to a + n - 1 of tpreq_mask_i in header bits 127:64,
where a is the offset of the access in its 64-byte block and n its size.

9.7 Response path and response buffer
-------------------------------------

The response buffer has one 64-byte slot per tracker entry, 16 slots of four
128-bit beats. It is built from nk_ram_1r1w with 64 words of 128 bits, which
maps to two 64 x 64 register file macros, and is addressed by {tag, beat}.
Allocating a tracker entry therefore reserves room for the largest response,
and every response flit is written the cycle after it arrives, so the
response VCs never stall at the NI.

Response flits are placed as follows. The beat of a single-flit response is
address bits 5:4 of the request, and the 64-bit word of the flit is written to
both halves of that beat. A multi-flit response writes its data flits to
consecutive beats starting at the first beat of the access (0 for 64 bytes,
address bit 5 times 2 for 32 bytes). An ACK writes nothing. The status of the
head flit sets tprsp_err_o for every beat of the response.

A response is complete when its tail or single flit is written, and complete
responses are delivered to the tile port in the order they completed, one
beat per cycle while tprsp_ready_i is high. A WRITE is answered with one beat
with tprsp_store_o high and zero data. The tracker entry is freed when the
read of its last beat is issued, never when the tail arrives, so a reused tag
can never overwrite a response that is still waiting for the tile port.

9.8 Router link
---------------

Arriving flits are registered once. Response flits go to the response buffer
and request flits to the home side (Section 9.9). A freed buffer slot is owed
as a credit to the router, and the owed credits are returned one per cycle in
rotating VC order. This keeps up because at most one flit arrives per cycle.

The NI keeps one credit counter per VC of the router's local input, set to 4
by reset. The request injector and the response injector share the outgoing
link flit by flit. Each cycle one of them with a flit and a credit for its VC
sends, and they alternate when both can. Flits of one VC stay contiguous from
head to tail, because each injector sends one packet at a time. A request
packet that waits for credits never holds back a response, which is what
keeps responses draining at a tile that is both a requester and a home.

9.9 Home side
-------------

Request flits are held in a four-flit ejection buffer per VC level. One flit
per cycle moves to the queue of its partition, with the two levels taking
turns. A head flit moves only when its partition's queue has a free entry and
no packet of that partition is being assembled. Body and tail flits follow
their head into the same entry. Each partition queue holds two requests.
hreq_mask_o holds the addressed bytes for every operation, and for a WRITE of
16 bytes or more the header mask shifted to the access's offset.
hreq_wdata_o holds the word of a single flit in all eight word lanes. The
hart ID is {src_y, src_x - 1} and hreq_is_hart_o is high for x codes 1 to 4.

Each partition has a response queue of four entries. An entry is reserved at
the grant, in grant order, and filled by hrsp_valid_i two cycles later, so
hrsp_space_o[p] is high while fewer than four entries are reserved, grants
still in the bank pipeline included. A request with a reserved operation code
(14 or 15) is not offered to nk_smem. The NI answers it itself with status
ACCESS and zero data, through the same response queue.

Response data is held in a 32 x 512 nk_ram_1r1w, which maps to twelve
32 x 46 register file macros. The responses with data that arrive in one
cycle are written together into the lowest free row, each in its own word
lanes (Section 9.3), and every entry records its row. A row is freed when the
last flit of every response in it has been sent, so at most 17 rows are in
use: one per queue entry and one for the packet being sent. Because the macro
output is valid only in the cycle after a read, the row of a packet is read
in the cycle before each of its flits. An ACK and a response with status
ACCESS take no row and carry zero data.

Responses are injected one packet at a time by a deficit round robin over the
four response queues, counted in flits. A queue is eligible when its head
response has its data, the router has a credit for the head's VC, and, for an
ACCESS response, the error port is free. Among eligible queues the next one
in rotating order with a positive deficit is served, and its deficit is
reduced by the packet's length in flits. When no eligible queue has a
positive deficit, every eligible queue gets its quantum, WEIGHT flits (0 is
treated as 1), and one that becomes positive may be served in the same cycle.
A queue that empties has its deficit cleared. The rotation stays on a queue
while its deficit remains positive. Each queue therefore receives flits in
proportion to WEIGHT among the queues that stay backlogged. With two remote
partitions of weights 2 and 4 saturating one home's response link, the
second received 0.667 of the response flits over 4,096 cycles (make test-ni,
line "weighted share").

9.10 NI regulator
-----------------

The bucket counts tokens in 8.8 fixed point. The costs of Section 9.4 are
listed in the following table.

=============================  ===============  =====
Request                        Size             Cost
=============================  ===============  =====
READ, FETCH, LR                up to 8 bytes    2
READ, FETCH                    16, 32, 64       3, 4, 6
WRITE                          up to 8 bytes    2
WRITE                          16, 32, 64       3, 4, 6
SC, AMO                        4 or 8 bytes     2
=============================  ===============  =====

The head request is injected once the bucket of the tile's partition holds at
least its cost, which is then subtracted. Every cycle each bucket gains
MESH_RATE and is limited to MESH_BURST. While the head request of the
bucket's partition waits to start, the limit is MESH_BURST plus that
request's cost, so the tokens earned while it waits for a VC, a credit or the
link are kept and the partition is served at MESH_RATE whenever it has work.
After the charge the bucket holds at most MESH_BURST, so a burst is at most
MESH_BURST plus the cost of one request. A bucket whose enable bit is clear is
held full and never delays a request. A request whose cost exceeds MESH_BURST
waits until the rate has delivered its cost and is then sent. With MESH_RATE
0.25 and MESH_BURST 2, under a saturating load that includes 64-byte
requests, each NI was charged 0.247 flits per cycle and every request
completed (make test-ni, lines "small burst"). Every partition keeps its
own bucket, but only the bucket of the tile's own partition is spent. With
MESH_RATE 0.5, MESH_BURST 16 and a saturating load, each NI was charged 0.49
to 0.50 flits per cycle (make test-ni, lines "regulated").

9.11 Error reports
------------------

A response with status ACCESS is reported as a WINDOW error (Section 11.5)
when its injection starts, with the operation, the requester's node, the
partition and the address of the request. A report is held until err_ready_i,
and an ACCESS response starts only when no report is pending. No report is
lost, and a slow error log delays only ACCESS responses.

9.12 Latency
------------

The unloaded latencies through the NI are listed in the following table, as
measured by make test-ni (scenario "unloaded", smallest value seen).

=============================================  ======
Path                                           Cycles
=============================================  ======
tpreq handshake to head flit on lnk_out        2
Single response flit on lnk_in to tprsp_valid  4
Single request flit on lnk_in to hreq_valid    3
hrsp_valid to response flit on lnk_out         3
=============================================  ======

10 Core and vector unit
=======================

10.1 Dispatch
-------------

The core sends every instruction of the major opcodes OP-V, LOAD-FP and
STORE-FP with a vector width encoding to nk_vseq when it reaches the commit
stage (WB), in program order. While mstatus.VS is Off (0) the core raises an
illegal-instruction exception instead. Every vector instruction that is
accepted sets mstatus.VS to Dirty. The dispatch signals are listed in the
following table, from the core's side.

===============  =====  ====  ==================================================================
Signal           Width  Dir   Description
===============  =====  ====  ==================================================================
vd_valid_o       1      out   Instruction at WB for dispatch
vd_insn_o        32     out   The instruction
vd_rs1_o         64     out   Value of rs1 (scalar operand, base address or AVL)
vd_rs2_o         64     out   Value of rs2 (stride, or vtype of vsetvl)
vd_ready_i       1      in    nk_vseq decides this cycle
vd_illegal_i     1      in    With ready: the instruction is illegal and not accepted
vd_vl_i          64     in    With ready: the new vl of vsetvl, vsetvli and vsetivli
===============  =====  ====  ==================================================================

Ready and illegal are combinational and may depend on valid and the
instruction. A handshake without illegal accepts the instruction into the
eight-entry queue of nk_vseq, and the core retires it, except a vector memory
instruction, which waits for its check (Section 10.3). vsetvl, vsetvli and
vsetivli are executed in the handshake, and the core writes vd_vl_i to rd.
With illegal, the core raises an illegal-instruction exception with mtval
holding the instruction. nk_vseq keeps ready low while its queue is full,
while its tile is changing its lane map (Section 13.9), and while a vector
CSR access is pending.

10.2 Vector CSRs and scalar results
-----------------------------------

The core reaches vstart (0x008), vxsat (0x009), vxrm (0x00A), vcsr (0x00F),
vl (0xC20), vtype (0xC21) and vlenb (0xC22) through the signals in the
following table. vlenb reads as 64 in the core itself. A write to vl, vtype or
vlenb is an illegal instruction in the core. vstart holds nine bits, enough
for the largest element index (511), and a write keeps bits 8:0 of its value
and drops the rest.

===============  =====  ====  ==============================================================
Signal           Width  Dir   Description
===============  =====  ====  ==============================================================
vc_valid_o       1      out   CSR access at WB
vc_addr_o        12     out   CSR address
vc_op_o          2      out   0 read only, 1 write, 2 set bits, 3 clear bits
vc_operand_o     64     out   Write, set or clear operand
vc_ready_i       1      in    Access performed this cycle
vc_rdata_i       64     in    Old value, with ready
===============  =====  ====  ==============================================================

nk_vseq raises ready only when every older vector instruction has completed,
so a read of vxsat sees every saturation of older instructions.

Instructions that return a scalar (vmv.x.s, vcpop.m, vfirst.m) write it
through the signals in the following table. The core marks rd pending in its
scoreboard at dispatch and clears it when the result is written.

===============  =====  ====  ==============================================================
Signal           Width  Dir   Description
===============  =====  ====  ==============================================================
vr_valid_i       1      in    Scalar result valid
vr_ready_o       1      out   Result taken
vr_rd_i          5      in    Destination register
vr_data_i        64     in    Value
===============  =====  ====  ==============================================================

10.3 Vector memory check
------------------------

nk_vlsu checks the address of every active element of a vector memory
instruction against PMP and the partition windows before any element past
it is accessed. Active elements are those from vstart to the end of the
access whose mask bit is set, or all of them for an unmasked access.
Masked-off elements and those below vstart never fault. A unit-stride
access (mask and whole-register accesses included) whose range from vstart
to its end lies in one permitted region is checked in one step when it is
dispatched, and this check of the next instruction overlaps the execution of
the current one. Every other access is checked element by element, in
element order, when it reaches execution (Section 10.9): a strided or
indexed access, and a unit-stride access whose range is not wholly
permitted, whose base is not aligned to its EEW, or whose range holds bytes
both in and outside the tile's own memory. An active element whose
address is not aligned to its EEW raises an address-misaligned exception,
and one that is not permitted an access fault. The result goes to the core
on the signals of the following table, in dispatch order, one per vector
memory instruction.

===============  =====  ====  ==============================================================
Signal           Width  Dir   Description
===============  =====  ====  ==============================================================
vm_chk_valid_i   1      in    Check result of the oldest unchecked vector memory instruction
vm_chk_fault_i   1      in    An element faults
vm_chk_cause_i   4      in    mcause: 4, 5, 6 or 7
vm_chk_tval_i    64     in    Address of the faulting element
===============  =====  ====  ==============================================================

The core holds a vector memory instruction at WB until its check arrives.
Without a fault it retires. With a fault it traps with the given cause and
mtval. nk_vseq then sets vstart to the index of the first faulting active
element and completes the elements before it, and no element from it on is
accessed. On return the instruction restarts from vstart. For an access
checked element by element, the result is given once every element request
before the first faulting element has been answered by the tile port, so a
request that the port blocks (Section 8.5) is reported in the same way. Every
vector instruction honours vstart, and vstart is zero after any vector
instruction completes. The PMP settings and the privilege mode that apply are
those in the core when the check runs, which cannot change while the
instruction is held at WB.

The core gives nk_vlsu its PMP state on pmp_cfg_o (eight 8-bit pmpcfg fields,
64 bits) and pmp_addr_o (eight 38-bit pmpaddr values, 304 bits, address bits
39:2), and the privilege mode on priv_u_o (high in U mode). nk_vlsu matches
PMP regions at the core's 8-byte grain: a TOR bound ignores pmpaddr bit 0,
and an NA4 field is taken as NAPOT. A range check compares each end of the
range with every region once, so a range that a NAPOT region may split
without holding either end counts as not wholly permitted and is checked
element by element.

10.4 Ordering of scalar and vector memory operations
----------------------------------------------------

The vector unit gives the core the signals in the following table, and the
core gives it core_st_pending_o, high while any store of the core is
unacknowledged.

==================  =====  ====  =============================================================
Signal              Width  Dir   Description
==================  =====  ====  =============================================================
vm_ld_pending_i     1      in    An accepted vector load has not completed
vm_st_pending_i     1      in    An accepted vector store has not completed, acknowledgments
                                 included
vm_ld_lo_i          40     in    Lowest byte address of every pending vector load
vm_ld_hi_i          40     in    Highest byte address of every pending vector load
vm_st_lo_i          40     in    Lowest byte address of every pending vector store
vm_st_hi_i          40     in    Highest byte address of every pending vector store
==================  =====  ====  =============================================================

Each range is the union of the bytes of the pending accesses of its kind,
and a scalar load is compared with it by its whole span, from its address to
its address plus its size less one. The accesses join the ranges as follows:

* A unit-stride load or store joins its kind's range with the lowest and the
  highest byte of its elements from vstart to its end, masked-off elements
  included, two cycles after nk_vlsu takes it for its check. A base at or
  above 2^40, or a highest byte past 2^40 - 1, which would wrap in the 40-bit
  range, joins as the whole space instead.
* A strided or indexed load joins the load range with the lowest and the
  highest byte of the active elements it accessed, in the cycle before its
  check result, because those elements are accessed before the result is
  given (Section 10.3).
* A strided or indexed store opens the store range to the whole space (zero
  to all ones) when it is taken for its check, and the range stays open
  until vm_st_pending_i falls, so a scalar load always waits for it.

Each join takes place before the check result of its access, so no younger
scalar load can be sent before the access has joined, because the core holds
a vector memory instruction at WB until its result arrives. While no access
of a range has joined it yet, its low end is zero and its high end all ones,
so the range is never narrower than what is pending. A range returns to that
state when its pending signal falls. The rules are these:

* A scalar store, LR, SC or AMO is not sent to the tile port while
  vm_ld_pending_i or vm_st_pending_i is high.
* FENCE, LR, SC and AMOs do not leave WB while vm_ld_pending_i or
  vm_st_pending_i is high, so every older vector store has been acknowledged
  by its home before them.
* A vector memory instruction does not start while core_st_pending_o is high.
* A scalar load is not sent while vm_st_pending_i is high and any of its
  bytes lies in vm_st_lo_i to vm_st_hi_i, nor while vm_ld_pending_i is high
  and any of its bytes lies in vm_ld_lo_i to vm_ld_hi_i.

The examples in the following table show the comparison by span, for a
vse8.v of eight bytes at 0x1000_0043, which gives the store range
0x1000_0043 to 0x1000_004A.

==========================  ===================================================
Scalar load while pending   Outcome
==========================  ===================================================
ld at 0x1000_0040           Waits, because bytes 0x43 to 0x47 lie in the range
ld at 0x1000_0048           Waits, because bytes 0x48 to 0x4A lie in the range
lw at 0x1000_004C           Sent, because its bytes lie above the range
ld at 0x1000_0038           Sent, because its bytes lie below the range
==========================  ===================================================

A vector memory instruction that follows a scalar load of the same bytes,
or an LR, SC or AMO of the same 8-byte word, is ordered as the following
table gives. The orders hold at every home and on every path of nk_vlsu
(the local port, the remote port and the element engine of Section 10.9).
A byte of a vector access is one that an active element reads or writes. In
tile memory the bank trace (Section 17.2) shows the accesses of one word in
the order the bank performed them.

=============  ===============================  ===========================================================
Older access   Younger vector access            What is seen
=============  ===============================  ===========================================================
Scalar load    Store that writes a byte the     The load returns the byte as it was before the store. In
               load reads                       the bank trace the load's read of the word comes before
                                                the store's write.
Scalar load    Load that reads a byte the       The vector load returns the value that the scalar load
               scalar load reads                returned or a value written to the byte later. In the bank
                                                trace the scalar read of the word comes first.
LR, SC or AMO  Load or store of any byte of     The atomic is performed first. A load returns the word as
               the atomic's 8-byte word         the atomic left it, a store's bytes replace the atomic's,
                                                and a store after an LR clears its reservation, so the SC
                                                that follows fails. In the bank trace the atomic's access
                                                of the word comes first.
=============  ===============================  ===========================================================

One hart's accesses to different bytes that none of these rules orders may
be performed in any order, and a FENCE orders them.

10.5 FIR kernel
---------------

The FIR throughput target (at least 80% of the 256 MAC per cycle peak) is
measured on the kernel described here. Every hart filters int16 samples in
its own tile memory with 32 int16 taps and writes int16 outputs to its own
tile memory, so no request leaves a tile while it runs. The kernel is
listed in the following table.

=====================  ===================================================================
Item                   Value
=====================  ===================================================================
Taps                   32, held in tile memory. Four taps are read with one ld during the
                       second tap of the four before them
Block                  128 outputs: vtype e16, m4, vl 128
Operands               Tap k multiplies x[n + k] of the block's outputs n, held in group
                       k mod 4 (v0, v4, v8 and v12)
Odd tap k              vle16.v of the operand of tap k + 1 at byte offset 2(k + 1) (eight
                       element groups), then vwmacc.vx. Tap 31 loads tap 0 of the next
                       block
Even tap k             vslide1down.vx of its own operand into the operand of tap k + 1,
                       shifting in sample 128 + k, then vwmacc.vx (vwmul.vx for tap 0)
Scalar operands        A .vx instruction takes the low 16 bits of its register, so the
                       registers of taps and samples are shifted down (srli) after each
                       use. The 32 samples after the block are read with eight ld at its
                       start
Accumulator            SEW 32, LMUL 8, two groups (v16 and v24) used by alternate blocks
Per block              vnclip.wi by 10 with vxrm 0 (round to nearest up) into v4 after
                       tap 1 of the next block, then vse16.v before tap 4 of the next
                       block. The last block is narrowed and stored after its taps
MACs per block         4,096
Run                    Two warm-up blocks, a barrier of all 16 harts, then eight measured
                       blocks between two mcycle reads, all by the same code
MAC rate               Sum of the MACs of all harts divided by the cycles from the earliest
                       start to the latest end; the end is read after a scalar load that
                       waits for the last vector store
=====================  ===================================================================

nk_vlsu and the cross-lane network each form the operand of every other
tap, beside the MAC, which takes eight cycles per tap, so the budget of the
schedule is the 256 cycles of the MAC per block. A load for every tap would
need about ten cycles of nk_vlsu per tap, and a slide at every tap takes
about twelve cycles of the cross-lane port while the MAC runs. nk_vlsu has
two execution slots, one for each load/store slot of nk_vseq, so a load
starts only after the load two ahead of it has completed. A load completes
in the cycle that the lanes report the write of its last group, nine to ten
cycles after that group is generated, and nk_vseq frees the slot in the
following cycle and hands the next load to nk_vlsu one cycle after that.
After the store of a block, a load sends no local group until every group
of the store has left the store stages (Section 10.9). The core holds each
vector instruction at WB for one cycle after its dispatch handshake, and a
vector memory instruction also for one cycle after its check result.

The samples are read before the block's first vle16.v, because a scalar
load of bytes that a pending vector load reads waits for it (Section 10.4).
The taps are read four at a time, because the tile port grants a scalar
load and a vector group in different cycles. The figures measured by make
fir are listed in the following table.

=====================================  ==========================================
Figure                                 Value
=====================================  ==========================================
MAC rate, 16 harts                     210.3 MACs per cycle, 82.2% of the peak
Eight measured blocks                  2,493 cycles, about 312 per block
=====================================  ==========================================

The expected outputs and the final vxsat of every hart are computed by
dv/tests/fir_golden.py, independently of the model. make fir runs the kernel
(dv/tests/cases/fir.S) on the cluster and prints the MAC rate, and make
fir-model checks its results on the model.

10.6 Lane array
---------------

nk_lane_array holds the five lane slices and nk_xlane. nk_vseq issues
micro-operations to it on three ports (ALU, MAC and cross-lane), and nk_vlsu
reads and writes the VRF through it one element group at a time. The
micro-operation fields are defined in nk_lane.vh (NK_LN_U_* for the ALU and
MAC, NK_XL_U_* for the cross-lane port). Word addresses name one 64-bit word
of a lane slice: register r, word w is address 2r + w. The ports are listed
in the following table, from the array's side.

====================  =====  ====  ==========================================================
Signal                Width  Dir   Description
====================  =====  ====  ==========================================================
lane_map_i            12     in    Slot of each logical lane, three bits per lane
lane_idle_o           5      out   Per slot: no work in flight and the lane map settled
alu_valid_i           1      in    ALU micro-operation offered
alu_ready_o           1      out   ALU micro-operation taken in this cycle if valid
alu_uop_i             130    in    ALU micro-operation
mac_valid_i           1      in    MAC micro-operation offered
mac_ready_o           1      out   MAC micro-operation taken if valid
mac_uop_i             130    in    MAC micro-operation
xl_valid_i            1      in    Cross-lane micro-operation offered
xl_ready_o            1      out   Cross-lane micro-operation taken if valid
xl_uop_i              137    in    Cross-lane micro-operation
alu_done_o            1      out   One ALU micro-operation completed in every lane
alu_done_tag_o        2      out   Its tag, with alu_done_o
alu_done_sat_o        1      out   Some lane saturated, with alu_done_o
mac_done_o            1      out   One MAC micro-operation completed in every lane
mac_done_tag_o        2      out   Its tag
mac_done_sat_o        1      out   Some lane saturated
xl_done_o             1      out   One cross-lane micro-operation completed
xl_done_tag_o         2      out   Its tag
xl_done_data_o        64     out   Scalar result of vmv.x.s, vcpop.m and vfirst.m
vxsat_o               1      out   alu_done_o and alu_done_sat_o, or the same for the MAC
ls_rd_valid_i         1      in    VRF read of one element group
ls_rd_ready_o         1      out   Read taken if valid
ls_rd_addr_i          6      in    Word address
ls_rd_data_valid_o    1      out   Read data of the oldest read
ls_rd_data_ready_i    1      in    Read data taken
ls_rd_data_o          256    out   One word per logical lane, lane 0 lowest
ls_wr_valid_i         1      in    VRF write of one element group
ls_wr_ready_o         1      out   Write taken if valid
ls_wr_addr_i          6      in    Word address
ls_wr_data_i          256    in    One word per logical lane
ls_wr_be_i            32     in    Byte enables, eight per logical lane
ls_wr_done_o          1      out   The oldest write is in the VRF of every lane
copy_valid_i          1      in    Copy of a whole VRF slice offered
copy_ready_o          1      out   Copy taken if valid
copy_from_i           3      in    Slot whose 64 words are copied
copy_to_i             3      in    Slot that receives them
copy_done_o           1      out   The last word of the copy is written, one cycle
tst_valid_i           1      in    Test bus command for this tile (Section 13.7)
tst_slot_i            3      in    Lane slot of the command, 0 to 4
tst_cmd_i             2      in    0 WORD, 1 ARM, 2 ABORT
tst_word_i            3      in    Word code of a WORD command
tst_data_i            64     in    Pattern word of a WORD command
tst_idle_i            8      in    IDLE_CYCLES, static while a test is armed
tst_done_o            1      out   Answer of the lane under test, one cycle
tst_result_o          2      out   With tst_done_o: 0 PASS, 1 FAIL, 2 ABORTED
====================  =====  ====  ==========================================================

Every ready of the array comes from a flip-flop in nk_xlane and never
depends on the valid of its own port. A ready is low while rst_ni is low and
in the first cycle after its release. The cross-lane and the two VRF ports
have one holding register each. A transfer that the mapped slots do not all
take in the cycle it is taken waits there and goes to them in a later cycle,
ahead of every later transfer of that port. In every cycle after the first,
such a ready is high exactly when the port's holding register was empty at
the end of the cycle before, and for xl_ready_o also when no copy was taken
or running then. The ALU and MAC ports send every micro-operation to the
slots from an output register, at the earliest in the cycle after it is
taken, with a second register behind it. alu_ready_o and mac_ready_o are
high, in every cycle after the first, exactly when at most one
micro-operation of their port was waiting in these registers at the end of
the cycle before. Each port therefore takes one transfer per cycle as long
as the slots take one per cycle, and it completes its transfers in the order
it took them. A micro-operation or VRF
access goes to every mapped slot in the same cycle. Words in a slot that no
logical lane maps to are not written. A transfer in a holding register
counts as work in flight for lane_idle_o.

The array does not check hazards between transfers. A transfer that reads a
word must be taken no earlier than the cycle of the done of every older
transfer that writes it, and a transfer that writes a word no earlier than
the done of every older transfer that reads or writes it. nk_vseq and nk_vlsu
keep this rule with their scoreboard, and the lane testbench applies it to
every item. A micro-operation that reads v0 counts v0 as a read word.

A MAC micro-operation at SEW 64 must not be vmulh, vmulhu, vmulhsu or vsmul,
which Zve64x makes illegal (Section 18). The MAC keeps only the low half of
a 64-bit product, so their results are not defined. nk_vseq never issues
them, and a bound assertion checks the MAC port for them.

nk_xlane computes the element range of every ALU and MAC micro-operation
once for each slot, from vstart, vl, the element index and the slot's logical
lane, and sends it with the micro-operation, so the lanes do not derive it
themselves. Each lane then forms its element enables once, at accept, from
that range and its copy of v0.

The lane map is registered where it enters nk_xlane. In the tile it comes
from nk_xlane_spare (Section 13.9), which changes it only while every bit of
lane_idle_o is high, and lane_idle_o stays low until the registered copy
equals lane_map_i, which takes one cycle.

The copy port moves the 64 words of the VRF slice of slot copy_from_i into
slot copy_to_i, by physical slot and whatever the lane map, for the fence of
Section 13.9. copy_ready_o is high while no copy runs, from the second cycle
after the release of reset. Once a copy is taken, xl_ready_o stays low until
copy_done_o. nk_xlane first finishes the cross-lane micro-operations it took
before the copy or in the same cycle, whose dones still appear on
xl_done_o, and then copies one word per micro-operation through its own
engine. The copied words raise no xl_done_o, and lane_idle_o is low while
the copy runs. A copy must be presented only while every bit of lane_idle_o
is high, with two different slots of 0 to 4, and nothing may be offered on
the ALU, MAC and VRF ports until copy_done_o. In the tile nk_xlane_spare
presents it while nk_vseq is fenced.

The test bus reaches the array already matched to its tile. nk_tile registers
every command whose tst_tile_o names the tile, so tst_valid_i is high one
cycle after nk_lhm sent it, and registers tst_done_o and tst_result_o once
more on the way back. tst_slot_i picks the lane. The lanes' answers are ORed
onto tst_done_o and tst_result_o, because nk_lhm addresses one lane between
an ARM and its answer. A command may name any slot, the spare included. The
test itself is described in Section 13.8.

The sizes and latencies in the following table were measured by make test-
lane. The shortest latency is from the cycle a transfer is taken to the cycle
of its done. The copy, test and map request figures are the longest seen,
with test clocks from the nominal period to 1.7 times its frequency. The
longest test is one whose result push never comes, answered FAIL on the
capture limit of Section 13.8. A
chained vwmacc.vx at SEW 16, eight micro-operations per tap over sixteen
taps, runs at one micro-operation per cycle as long as the MAC latency is at
most eight cycles.

=========================================  ===========================================
Figure                                     Value
=========================================  ===========================================
Shortest latency, ALU                      7 cycles
Shortest latency, MAC                      6 cycles
Shortest latency, cross-lane               4 cycles
Shortest latency, VRF write                2 cycles
Chained vwmacc.vx, 128 micro-operations    130 cycles
Slice copy, accept to copy_done_o          73 cycles
Lane test, start to answer                 40 cycles
Lane map request, map_req_o to map_ack_i   226 cycles, with the drain of up to 13 queued
                                           micro-operations and a 24-cycle stall
Operand and micro-operation queues         2 entries per unit and stream
ALU and MAC write-back queues              8 and 4 entries
=========================================  ===========================================

An operand queue asks for its bank in the cycle an entry is pushed when no
older entry is waiting, so its data reaches the head one cycle later. Two
entries cover that cycle and one cycle lost to a bank conflict, which the
random tests see on about 5% of lane 0's read requests. Deeper queues shorten
no test: make test-lane, rebuilt with NK_LN_UQ_DEPTH and NK_LN_XQ_DEPTH at
four, runs the same number of cycles as with two.

At a bank's write port the two MAC write-back ports go ahead of the ALU, the
VRF write port and the cross-lane writes, which share what is left round
robin. The MAC write-back queue therefore never waits on a bank, so a load
that writes the banks of a chained multiply-accumulate delays the load and
not the MAC. make fir measured 3,041 cycles with this order and 3,081 with
every writer in one round robin.

10.7 Pipeline costs
-------------------

The core issues one instruction per cycle when nothing stalls it. The costs
of the other cases are listed in the following table, for a warm instruction
cache and a trained branch history table. A bubble is a cycle in which no
instruction leaves EX.

===============================================  ================================
Case                                             Cost
===============================================  ================================
ALU result used by the next instruction          No stall (bypass from MEM or WB)
Local load used by the next instruction          Three bubbles
Local load used by the third instruction         One bubble
Local load used by the fourth instruction        No stall
Branch predicted taken, and JAL                  One bubble
Branch mispredicted, in either direction         Three bubbles
JALR (predicted not taken)                       Three bubbles
Independent multiplies                           One per cycle
Multiply result used by the next instruction     Two bubbles
DIV, DIVU, REM, REMU                             36 cycles in EX
DIVW, DIVUW, REMW, REMUW                         20 cycles in EX
===============================================  ================================

The local load costs are those of a load granted in the cycle after its
handshake, the earliest grant of the tile port (Section 8.2), which it gets
when its bank is free. Each cycle that the bank is taken by another source
adds one bubble. make test-core measures these costs with a tile port model
that grants at that earliest cycle.

A branch is resolved in EX and its redirect reaches the fetch address one
cycle later, from a register, which gives the third bubble of a misprediction
or a JALR. Reset sets every counter of the branch history table to weakly not
taken (binary 01). The multiplier is pipelined over EX, MEM and WB: Booth radix-4
partial products and their carry-save sum in EX, the lower half of the final
add in MEM and the upper half in WB. The divider is iterative, radix 4, and
holds EX while it runs.

10.8 Vector sequencer
---------------------

nk_vseq holds every accepted instruction in its queue until a slot of the
instruction's functional unit is free. Each of the four units (ALU, MAC,
cross-lane network, load/store unit) has two slots, so a unit takes its next
instruction while the previous one still waits for its last results. The
ALU, MAC and cross-lane ports each send at most one micro-operation per
cycle, and a micro-operation covers one element group, which is one 64-bit
word in each lane. The load/store slots hand whole instructions to nk_vlsu,
which moves one element group per cycle.

A micro-operation issues once no older instruction still has to write a word
that it reads, or to read or write a word that it writes. A word is released
when the lanes report done for the last micro-operation of the instruction
that reads or writes it, or for a later one, or when nk_vlsu reports the
group that holds it. A slide whose offset is not a multiple of the element
group reads each source word in two consecutive groups, and the word is
released with the second. The verdict is taken in the cycle before issue,
so a chained consumer issues its group two cycles after the done of the
producer's group at the earliest. A reduction runs its
accumulation steps on the ALU port and its final step on the cross-lane port,
and a masked instruction keeps v0 from being written by younger instructions
until its last micro-operation is done.

A vsetvli with rd and rs1 both x0 keeps vl. Where it changes the SEW/LMUL
ratio, which RVV 1.0 reserves, vl is kept up to the new VLMAX and vill is not
set.

Element i of a register group at element width EEW sits in logical lane
i mod 4, at index i / 4 within the lane, and mask bit i sits in lane i mod 4
at bit i / 4, so the byte layout of a register depends on the width it was
written at. nk_vseq records for every register the element width of its
last write, or the mask layout. A register
that an instruction reads at another layout, or writes only in part while it
is recorded at another layout, is first rewritten by a reshuffle
micro-operation on the cross-lane port, one register at a time. The cases are
listed in the following table.

===================================  ==========================================================
Register                             Converted to
===================================  ==========================================================
Source read at another width         The width the instruction reads it at
Data register read as a mask, or     The mask layout, or the data width
mask register read as data
v0 as the mask of a masked           The mask layout, unless a slide or a vector store also
instruction                          reads v0 as data
Destination written in part          The destination width (masked, tail or prestart
                                     elements, a slide up with a non-zero offset, a scalar
                                     move, a reduction, a mask result)
Accumulator of vmacc, vnmsac,        The destination width
vmadd, vnmsub and vwmacc forms
Source group of a whole-register     The layout of the group's first register, which the
move                                 destination then records
===================================  ==========================================================

A masked reduction whose vd is v0 reads v0 in the mask layout in its
accumulation steps, and v0 is converted to the destination width behind
them, before the final step writes element 0. Where a masked vwredsum or
vwredsumu into v0 also has its vs1 inside its vs2 group, the deferred
reshuffle of vs1 below is linked to it as usual, and the conversion of v0
is a second reshuffle on the other cross-lane slot, held until every
accumulation step is done.

A whole-register store unpacks each register in its own recorded layout, and
vlm.v writes its bytes in the EEW 8 layout, because in the mask layout one
VRF byte holds bits of four memory bytes. A slide up whose offset reaches vl
writes no element.

A register that one instruction needs in two layouts is converted by a
deferred reshuffle. It is allocated on the cross-lane port just before the
instruction, converts one word at a time, and is linked to the instruction
instead of being ordered by age: the reshuffle converts a word only after
the instruction has released it, and the instruction writes the word, or
reads it in the new layout, only after the reshuffle has converted it. The
cases are listed in the following table. Word w counts the words of the
converted range from 0, and d counts the completed micro-operations of the
instruction. f is the group of the element at vstart, counted in the unit
of the instruction's micro-operations on its port: destination groups for
the narrowing and the ALU widening and extension, source groups on the MAC
port and for a mask result. For vwmul.vv v8, v12, v20 at e32, m4 and
vstart 16, f is 2 on the MAC port, and for vzext.vf4 v8, v14 at e64, m8
and vstart 32, f is 8 on the ALU port.

=============================  ====================================  =====================================
Instruction                    Reshuffle converts                    Word w is converted once
=============================  ====================================  =====================================
Narrowing written in part      The destination group, from the       2f + d > w
onto the low part of its own   source width to the destination
source (vnsrl.wi v4, v4, 0     width
with v4 at EEW 32, vl below
VLMAX)
vwredsum or vwredsumu whose    vs1, from 2 x SEW back to SEW, after  d > w (word 0 after the first step,
vs1 lies inside its vs2        it was converted to 2 x SEW for the   which takes the seed)
group, with vstart 0 and vs1   seed
differing from vs2 and vd
Widening or extension written  The source group, from the source     (f + d) / k > w, with k the width
in part with its source in     width to the destination width        ratio on the ALU port (2, 4 or 8) and
the top of its destination                                           1 on the MAC port
(vwadd.vv v2, v3, v6 at vl
below VLMAX)
Mask result onto the low part  vd, from the source width to the      f + d > w
of its source group (vmseq.vv  mask layout
v8, v8, v12)
vwredsum or vwredsumu whose    vd, from SEW to 2 x SEW               After the last accumulation step. The
vd lies inside its vs2 group                                         final step waits for the reshuffle
=============================  ====================================  =====================================

A narrowing issues two micro-operations per destination group, and the
second one reads and writes the destination word, so the word that the first
micro-operation of a group reads as a source is converted before the second
writes it. Every destination word of the narrowing therefore waits for its
conversion, which adds the cross-lane latency to the first group.

The conditions of the table hold only while the instruction still has
micro-operations to issue. When vl or vstart leave out the last
micro-operations (vwadd.vv v2, v3, v6 at e16, m1 and vl 20 reaches d = 3,
and word 1 would need d = 4), every word not yet converted is converted in
place once the instruction's last micro-operation is done. An instruction
that issues no micro-operation (vl 0, or vstart at or above vl) completes
at once and its reshuffle converts the whole range. Such an instruction
records its destination layout like any other, so the register and its
record agree afterwards. From then on the remaining words wait only for
the cross-lane port and for older instructions that still write or read
them, and the link closes with the done of its last word.

Only one link is open at a time. An instruction that needs a link waits at
the queue head until the previous link has closed. Any other instruction is
allocated as usual and waits for the reshuffle's words as for those of any
older writer. The link holds only its own instruction. While the instruction
still waits for a slot of its unit, older instructions go on as usual, and
the final step of an older reduction does not wait for the reshuffle.

Each lane slice has two scratch words above its 64 register words, at lane
VRF addresses 64 and 65, which hold one register's words in a second layout
while one instruction runs. The micro-operations reach them through three
flags, listed in the following table, and never by address.

=================  ====  ================================================================
Flag               Port  Effect
=================  ====  ================================================================
NK_XL_U_SCR        XL    A reshuffle writes scratch word (VD mod 2) instead of word VD
NK_LN_U_SCR_OLD    ALU   The old destination word VD is read from scratch word (VD mod 2)
NK_LN_U_SCR_OLD    MAC   The odd old destination word VD + 1 is read from scratch word 1
NK_LN_U_SCR_V0     ALU,  A read of word 0 or 1 as vs1 or vs2 data is taken from scratch
                   MAC   word 0 or 1
=================  ====  ================================================================

The last word of a widening or extension onto the top of its destination is
read as a source and written as destination by the same micro-operation, and
so is the first word of a mask result onto its source. When that
micro-operation is issued, the linked reshuffle converts this word into its
scratch word instead of in place and without waiting for the release, and
the micro-operation reads its old destination from there. When it is not
issued (vl or vstart leave the word out), the word is converted in place
after the instruction, like the other words it leaves out.

A masked ALU or MAC instruction that reads v0 as data (vadd.vv v4, v0, v6,
v0.t, or vmerge.vvm v4, v0, v9, v0) first has v0 rewritten into the scratch
words in the layout it reads as data. This reshuffle is ordered by age as a
writer of v0. v0 is then converted to the mask layout in place, unless it
is in that layout already, and the instruction reads its v0 data from the
scratch words. RVV 1.0 reserves these encodings, because v0 is read at two
element widths, and nk_vseq executes them with the result that the
instruction has when v0 is read once as the mask and once as data.

A reshuffle that writes the scratch words waits at the queue head until no
instruction or reshuffle that uses them is in flight. The scratch words
hold nothing between instructions, so the slice copy of Section 10.6 leaves
them out.

An indexed load may share registers between its destination group and its
index group at another EEW, as RVV 1.0 allows (vluxei8.v v8, (a0), v15 at
e64, m8 with the index in the top register of the destination, or
vluxei64.v v8, (a0), v8 at e8, m1 with the destination on the lowest
register of the index group). A shared register is not converted to the
destination width. It is converted to the index width first if it is
recorded at another layout, keeps that record, and nk_vlsu writes the
loaded elements into it in the index layout (Section 10.9). The indices not
yet read and the tail, masked-off and prestart bytes therefore never move,
and a restart from vstart after a fault finds the elements written before
the fault and the remaining indices in one layout.

nk_vseq answers an instruction with illegal (Section 10.1) when its
register groups or vstart break one of the rules of the following table,
which RVV 1.0 gives. A group of n registers is aligned when its first
register is a multiple of n, and the destination of a mask result or a
reduction and vs1 of a reduction count as one register.

=========================================  =================================================================
Instructions                               Illegal when
=========================================  =================================================================
Every instruction with a register group    A group is not aligned at its EMUL (whole-register accesses and
                                           moves at their register count, an index group at its own EMUL)
Widening and narrowing instructions        SEW is 64 or LMUL is 8
Widening reductions                        SEW is 64
Masked instructions (vm = 0) that write    vd is v0. Reductions, vector stores and mask results other than
vector registers                           vmsbf, vmsif and vmsof are exempt
vadc, vsbc and vmerge                      vd is v0
Widening instructions                      A narrow source group overlaps the destination group other than
                                           in its upper half
Narrowing instructions                     The destination overlaps the source group other than in its
                                           lowest-numbered registers (vd equal to vs2)
Mask results at LMUL 2 to 8                vd lies in the vs2 or vs1 group other than on its lowest register
vzext and vsext                            The source overlaps the destination group, unless the source
                                           group is at least one register and lies in the destination's
                                           highest-numbered registers
viota, vmsbf, vmsif and vmsof              vd overlaps vs2
vslideup and vslide1up                     The destination group overlaps the vs2 group
Reductions, vcpop.m, vfirst.m, viota,      vstart is not zero
vmsbf, vmsif and vmsof
=========================================  =================================================================

The overlaps that are not converted are listed in the following table. In
each of them one word is still read in one layout and written or read in
another.

=========================================  =================================================================
Instruction                                Word read in one layout and written or read in another
=========================================  =================================================================
vwredsum whose vs1 equals vs2, or whose    The first step reads vs1 as the seed and the same word as a source
vs1 lies in vs2 with vstart above 0        group (with vstart above 0 the seed step is not known to come first)
vwredsum whose vs1 and vd both lie in its  The vs1 link is taken, and vd stays in the vs2 layout
vs2 group
Masked slide, or masked vector store,      The cross-lane engine and nk_vlsu have no scratch path, so v0 keeps
that reads v0 as data with v0 at another   its data layout
layout
Masked ALU or MAC instruction that reads   v0 takes the scratch words, and the other overlap is not linked
v0 as data and has another overlap of
this section
Masked indexed access whose index group    v0 is converted to the index width, and nk_vlsu still reads the
includes v0                                mask bits from it as if it were in the mask layout
=========================================  =================================================================

RVV 1.0 reserves every case of this table, because one register is read at
two element widths.

10.9 Vector load/store unit
---------------------------

nk_vlsu checks each unit-stride instruction when it is dispatched (Section
10.3) and executes the checked instructions in order. Strided and indexed
instructions, and unit-stride ones whose check is deferred, are checked
when they reach execution, because the active elements need the mask and
the element addresses may need the index register. Two instructions can be
in execution at once, the older draining its last groups while the younger
starts. The access paths are listed in the following table.

=======================  ==================================================================
Access                   Path
=======================  ==================================================================
Unit-stride, local       Range wholly in the tile's own memory. The local port, up to four
                         words per group in one handshake; a misaligned group carries its
                         fifth word into the next group
Unit-stride, remote      Range wholly outside the tile's own memory. Loads read aligned
                         64-byte blocks into a four-block buffer ahead of the groups
                         (Section 8.4); store groups are gathered into aligned 64-byte block
                         writes, each with its own byte mask
Strided, indexed and     One single-element request per active element: a one-word request
deferred unit-stride     on the local port for the tile's own memory, otherwise a request on
                         the remote port, with up to four remote element loads outstanding
Mask and whole-register  As unit-stride at EEW 8
=======================  ==================================================================

nk_vlsu receives a layout for each register of the destination group and
packs every loaded group in the layout of its register. That layout is the
destination width, except in a register that an indexed load shares with
its index group, which keeps the index layout (Section 10.8).

Every byte is reached through the path of its home: a block in the tile's
own memory always on the local port, and every other block on the remote
port, also within one instruction. Two accesses to one byte therefore share
a path, and each path keeps the issue order of the accesses to one address
(the tile port per requester, the NI, nk_axi's same-block hold). nk_vlsu
issues on each path in program order, which the following rules keep:

* A unit-stride range with bytes both in and outside the tile's own memory
  is deferred to the element engine.
* While an older store has groups that have not yet left the store stages
  for their port, a younger load sends no local group and no remote block
  read.
* The element engine starts only when no older instruction is in execution
  other than a local unit-stride load, whose requests are then all ahead of
  its own on the local port.

These instructions run one at a time in an element engine, and no vector
memory instruction starts while one is executing. The element loads of such
an instruction enter the VRF write path only when no load group of an older
instruction is in flight. An indexed instruction starts like any other, and
nk_vseq lets it move only once no older instruction still has to write its
index register. The engine runs in three steps, while the core keeps the
instruction at WB:

1. It reads v0 if the access is masked and walks the elements in order, one
   a cycle, sending the address of every active element to the element
   check. A strided walk starts at element 0, whose address is the base,
   and adds the stride at each element. An indexed walk reads the index
   register one group at a time and takes each address as the base plus the
   zero-extended index. Both are formed modulo 2^64 for every stride, base
   and index, and an element whose address is 2^40 or above raises an
   access fault with its whole 64-bit address in mtval.
2. It walks the elements again and sends one request per active element
   before the first faulting one, reading the index groups again. A request
   is sent only once the request before it has been answered by the tile
   port. An element in the tile's own memory goes to the local port and
   every other element to the remote port. A request that the port blocks
   ends the walk there (Section 8.5).
3. It gives the check result, with the first faulting element of steps 1
   and 2, once every request is answered and, for a load, every element has
   arrived.

The index register is treated as read until the instruction completes.

While the partition hold of the tile is high (Section 11.4), nk_vseq keeps
its check request low and accepts no vector memory instruction, so the core
keeps the instruction at WB and its check begins under the table in force
after the commit. Other vector instructions are still accepted. The signals
of the hold inside the tile are listed in the following table.

=====================  =====  ====  ===========================================================
Signal                 Width  Dir   Description
=====================  =====  ====  ===========================================================
hold_i (nk_vseq)       1      in    Partition hold of the tile
vm_busy_o (nk_vlsu)    1      out   A check is running, or a checked instruction has not
                                    completed
=====================  =====  ====  ===========================================================

vm_busy_o rises in the cycle after a check request is taken and stays high
until the last instruction whose check has begun has completed: a load once
its last group is written to the VRF, a store once every local write is
granted and every remote write is acknowledged. Instructions that wait in the
queue of nk_vseq after their check count, and so does one whose check found
a fault, because it still completes the elements before the faulting one.
The tile raises held in the cycle after hold is high, the core is held,
vm_busy_o is low and the NI has no tracker entry in use.

11 Partition control
====================

11.1 Configuration bus
----------------------

nk_part drives the active partition table on a 2,250-bit configuration bus,
cfg_o, from flip-flops. Every consumer (tile port, NI, nk_smem, nk_axi,
nk_lhm) registers it once before use, so a change reaches every consumer
two cycles after nk_part copies it. The bus changes only during a commit. Its
layout is given in nk_cfg.vh. Partition p occupies bits 554p + 553 to 554p,
and within it window w occupies 59 bits from 59w: base (27:0), limit (55:28)
and permission (58:56). TILE_PART is at bits 2247:2216 and SAFETY_PART at bits
2249:2248.

11.2 Tile control signals
-------------------------

nk_part drives the signals in the following table to every tile, one set per
hart, from flip-flops.

================  =====  ===========================================================
Signal            Width  Description
================  =====  ===========================================================
mtip              1      Machine timer interrupt pending
msip              1      Machine software interrupt pending
meip              1      Machine external interrupt pending
barrier_evt       1      One-cycle barrier event (sets mip bit 16)
boot_addr         40     Boot address
fetch_en          1      Start fetching
hold              1      Partition hold (Section 11.4)
icache_inv        1      One-cycle instruction cache invalidate
================  =====  ===========================================================

The tile returns held, high while hold is high and the tile has no memory
operation outstanding (Section 11.4).

11.3 Boot
---------

After reset every hart is idle. When bit h of FETCH_EN is set, hart h starts
fetching at its boot address in M mode with mstatus.MIE clear. Clearing the
bit afterwards has no effect on a hart that has started.

11.4 Commit and quiesce
-----------------------

Software writes the shadow table and then the commit mask M to COMMIT. A
write to COMMIT while STATUS bit 0 is set is ignored. The involved tiles are
those whose partition in the active or the shadow table is in M. nk_lhm is
involved when the safety partition of either table is in M. The commit runs
these steps:

1. nk_part raises hold to every involved tile and to nk_lhm if involved.
2. A held tile sends no new tile-port request from the core (data or refill)
   and starts no new vector memory check. nk_vseq holds vector memory
   instructions before their check, so an instruction whose check has not
   begun is checked under the new table. The tile raises held once hold is
   high and nothing it issued is outstanding: no core load, store, AMO or
   refill without its response, no vector memory instruction whose check has
   begun and that has not completed, no tracker entry in use in its NI and
   no request waiting in a tile-port request register.
   nk_lhm raises held once its tracker is empty.
3. When every involved tile and nk_lhm have raised held, nk_part copies the
   shadow to the active table in one cycle: the blocks of the partitions in
   M, TILE_PART entries of the involved tiles, and SAFETY_PART if involved.
4. nk_part waits four cycles, pulses icache_inv to every involved tile, waits
   one more cycle, drops hold and clears STATUS bit 0.

In the core, hold stops a memory instruction before its request is shown and
keeps a cache miss from starting a refill. A data request or refill that was
already shown when hold rose stays valid until it is taken and counts as
outstanding. icache_inv clears every line of the instruction cache, and a
refill still in flight is not installed. The instructions in the pipeline
were fetched before the pulse, so the core fetches them again: the oldest
one that has shown no request, dispatch or vector CSR access is dropped at
WB without retiring, as an interrupted one would be, and fetching restarts
at its PC. Only the instruction at WB and one whose request was taken in the
cycle of the pulse can retire without being fetched again.

Every request of an involved partition was therefore checked and completed
under the old table, and every later request, instruction fetches from the
instruction cache included, is checked under the new one. Partitions that are
not involved keep running throughout.

No register setting keeps a request waiting for a later commit (Section 4.3,
note 2), so the requests that step 3 waits for always complete. STATUS bit 0
is clear from the eighth cycle after the first cycle in which step 3 finds
every involved held high and axi_busy_i low for every partition in M. The
wait before that is the time the involved partitions need to complete what
they have outstanding: the requests in the NI trackers and the tile-port
registers, and every element request of a vector memory instruction whose
check has begun (up to 512). Each request waits for its tokens at most its
cost divided by its bucket's rate, and N bursts of one partition queued at
nk_axi need at least N / AXI_QUOTA DRAM round trips one after another. A
strided DRAM load of 512 elements under AXI_QUOTA 1 therefore holds a commit
for about 512 round trips. When the only traffic of the partitions in M is
one hart's scalar DRAM accesses under AXI_QUOTA 1 with disabled buckets, and
the DRAM answers every burst within 60 cycles, STATUS bit 0 clears within
2,000 cycles of the COMMIT write. When it is instead one strided or indexed
DRAM access of n elements, each in its own 64-byte block, under the same
conditions with every burst answered within L cycles of its address
handshake, STATUS bit 0 clears within n x (L + 16) + 2,000 cycles of the
COMMIT write.

Inside a tile, held is formed from the signals listed in the following
table. Only hold and held cross to nk_part, so these names are internal to
the tile, and nk_part's port list (Section 11.6) stays the contract.

=======  ==============  ==================================================================
Unit     Signal          Meaning
=======  ==============  ==================================================================
nk_core  hold_i          Stop issuing memory instructions and instruction refills
nk_core  held_o          hold_i is high and no load, store, AMO or refill is outstanding
nk_vlsu  hold_i          Start no new vector memory check
nk_vlsu  vm_busy_o       A check is in progress, or an instruction whose check has begun is
                         queued or executing
nk_ni    idle_o          No tracker entry is in use
nk_smem  tport_idle_o    No core or nk_vlsu local request waits in a tile-port request register
nk_tile  held_o          Registered AND of hold_i, nk_core held_o, NOT vm_busy_o, idle_o and
                         tport_idle_o
=======  ==============  ==================================================================

11.5 Error reports
------------------

Errors found after a request has left its tile are reported to nk_part by
the NI of the home tile and by nk_axi, on the signals in the following table,
one set per reporter.

================  =====  ====  ===============================================================
Signal            Width  Dir   Description
================  =====  ====  ===============================================================
err_valid_o       1      out   Report valid, held until ready
err_ready_i       1      in    Report taken
err_kind_o        2      out   1 WINDOW, 2 BUS, 3 HART_REG
err_op_o          4      out   Operation of the request
err_node_o        5      out   Source node of the request, {y, x code}
err_part_o        2      out   Partition of the request
err_addr_o        40     out   Address of the request
================  =====  ====  ===============================================================

nk_part logs reports in an eight-entry log in the order it takes them. It
takes one report per cycle, in rotating order over its eighteen reporters
(tile 0 to 15, nk_axi, then its own HART_REG cases), so a waiting reporter is
passed over at most seventeen times. When the log is full, a report is
counted in ERR_STATUS and dropped.

11.6 nk_part ports
------------------

nk_part is placed east of row 0 at x code 5. Its ports are listed in the
following table. Per-hart vectors hold hart h in slice h, and the reporter
vectors hold tile t in slice t and nk_axi in slice 16.

=====================  =====  =======  ==============================================================
Port                   Dir    Width    Description
=====================  =====  =======  ==============================================================
clk_i                  in     1        Functional clock
rst_ni                 in     1        Synchronized reset, active low
s_axil_*                               AXI4-Lite slave, Section 2.1
in_flit_valid_i        in     1        Flit from the router east port of row 0
in_flit_i              in     143      The flit
in_credit_valid_o      out    1        Credit returned to the router
in_credit_vc_o         out    2        VC of the credit
out_flit_valid_o       out    1        Flit to the router
out_flit_o             out    143      The flit
out_credit_valid_i     in     1        Credit from the router
out_credit_vc_i        in     2        VC of the credit
cfg_o                  out    2250     Active partition table (Section 11.1), from flip-flops
mtip_o                 out    16       Machine timer interrupt pending per hart
msip_o                 out    16       Machine software interrupt pending per hart
meip_o                 out    16       Machine external interrupt pending per hart
barrier_evt_o          out    16       One-cycle barrier event per hart
boot_addr_o            out    16x40    Boot address per hart
fetch_en_o             out    16       FETCH_EN
hold_o                 out    16       Partition hold per tile
icache_inv_o           out    16       One-cycle instruction cache invalidate per tile
held_i                 in     16       Tile is held and has nothing outstanding
mtime_o                out    64       mtime, from flip-flops, for the time stamps of nk_lhm
lhm_hold_o             out    1        Partition hold to nk_lhm
lhm_held_i             in     1        nk_lhm is held and its tracker is empty
lhm_irq_set_i          in     5        One-cycle pulses setting IRQ_STATUS bits 5:1
hist_rdptr_o           out    32       HIST_RDPTR
hist_wrptr_i           in     32       HIST_WRPTR
lhm_reg_valid_o        out    1        Register access to nk_lhm, held until lhm_reg_ready_i
lhm_reg_write_o        out    1        The access is a write
lhm_reg_addr_o         out    16       Byte offset in the configuration space (0x8000 to 0xFFFC)
lhm_reg_wdata_o        out    32       Write data
lhm_reg_wstrb_o        out    4        Byte strobes of a write
lhm_reg_ready_i        in     1        Access done this cycle
lhm_reg_rdata_i        in     32       Read data, with ready
lhm_reg_err_i          in     1        With ready: the offset is not mapped (SLVERR)
err_valid_i            in     17       Error report valid per reporter
err_ready_o            out    17       Report taken
err_kind_i             in     17x2     Kind
err_op_i               in     17x4     Operation
err_node_i             in     17x5     Source node {y, x code}
err_part_i             in     17x2     Partition
err_addr_i             in     17x40    Address
axi_busy_i             in     4        busy_o of nk_axi
irq_o                  out    1        Cluster interrupt
=====================  =====  =======  ==============================================================

Until nk_lhm exists, lhm_reg_ready_i and lhm_reg_err_i are tied high, so every
offset from 0x8000 up answers SLVERR with zero read data, lhm_held_i is tied
high and lhm_irq_set_i is tied low.

11.7 nk_part operation
----------------------

The register bus toward nk_lhm carries one access at a time. lhm_reg_valid_o
and the other request signals stay stable until lhm_reg_ready_i is high for
one cycle, which also carries the read data and the error flag. The answer
of nk_lhm becomes the AXI4-Lite response.

Error reports are taken one per cycle. The grant is registered, so
err_ready_o does not depend on err_valid_i in the same cycle. The search for
the next grant starts at the slot after the one last granted and leaves out
the reporter being served, whose valid is still high in the cycle of its
ready.

The commit waits at step 3 also until axi_busy_i is low for every partition
in M. The copy, the icache_inv pulse five cycles later and the drop of hold
two cycles after that follow Section 11.4. A COMMIT write whose byte 0 strobe
is clear is ignored.

Register details that Section 4 leaves open are listed in the following
table.

================================== ==========================================================
Case                               Outcome
================================== ==========================================================
Read of COMMIT or ERR_POP          Zero, OKAY
ERR_INFO, ERR_ADDR_LO, ERR_ADDR_HI Zero while the log is empty
Active copy at 0x2008 and 0x200C   SLVERR
Write of IRQ_STATUS or SAFE_CLEAR  Bit 0 (ERR) is not affected
Set and clear of a sticky bit in   The bit is set
one cycle
PRESCALE lowered below the running The next increment of mtime happens in the next cycle,
count                              and counting restarts from zero
================================== ==========================================================

The mesh endpoint performs one request per cycle, in the order the flits
leave its ejection buffers. A 4-byte read of a 64-bit register returns the
addressed half in its byte lanes and zero in the other half. A request of
more than one flit, and a read of more than 8 bytes, is disallowed under
Section 5.2. It is answered with status OK, zero data and the length that
Section 7.3 gives, after all its flits have been taken, and it is logged as
HART_REG. A request whose source x code is not 1 to 4 is disallowed in the
same way. HIST_RDPTR is a 32-bit register in nk_part, reset to zero, and
hist_rdptr_o drives it to nk_lhm.

11.8 Programming for the service targets
----------------------------------------

The fairness and victim latency targets hold under the programming in this
section, and the programs that measure them program the cluster this way.
The regulators carry the shares: the rates of the partitions that reach a
link or port add up to less than its capacity, so each partition is served
at its programmed rate while it offers more, and the weights, set in the
same ratio, divide whatever remains contended. Partition p holds tiles 4p to
4p + 3 (TILE_PART = 0xFFAA5500), partition 0 is the safety partition and is
alone on VC level 1, and every partition has an open window. The settings
common to both scenarios are listed in the following table.

=========  ========  ======  ========  ==========  ================
Partition  Tiles     WEIGHT  VC_LEVEL  MESH_BURST  Programmed share
=========  ========  ======  ========  ==========  ================
0          0 to 3    4       1         8           40%
1          4 to 7    3       0         8           30%
2          8 to 11   2       0         8           20%
3          12 to 15  1       0         8           10%
=========  ========  ======  ========  ==========  ================

The targets rely on the following rules, which any other programming must
also keep:

1. For every link, home router port and the AXI R channel, the MESH_RATE
   values of the partitions that can send traffic over it add up to at most
   its capacity, counted in flits (requests and their responses, Section
   9.10) or in AXI beats. A home tile's memory is reached by remote
   partitions through one router port of one flit a cycle, so their rates
   add up to less than one flit a cycle there.
2. The tile's own partition reaches its banks through the tile port, so its
   PORT_RATE, together with the bank words that the remote rates bring, stays
   within the eight bank words a cycle.
3. WEIGHT is set in the ratio of the programmed shares. It only divides what
   the regulators leave contended (a bank, a home's response link, the AXI
   issue slot), so with rule 1 kept the shares follow the rates.
4. AXI_QUOTA of each partition covers its read rate times the DRAM round
   trip, and the quotas add up to at most 64.
5. MESH_BURST is at least 6 flits and PORT_BURST at least 8 words, so a full
   bucket pays a 64-byte request or a line refill without waiting. A bucket
   keeps the tokens earned while its request waits for anything else
   (Sections 8.6 and 9.10).
6. The safety partition, and any partition with a latency target, is alone
   on its VC level. Partitions that share a level share each router's VC
   buffers, the ejection buffer of a home NI (Section 9.9) and nk_axi's
   ejection buffers (Section 12.3). A head flit whose partition queue is
   full stops the other partition of its level at that buffer, so only
   partitions whose buckets are enabled and programmed by rules 1 and 2 may
   share a level. Partitions 1, 2 and 3 of this section share level 0 on
   that basis.

In the bank scenario, tile 5's memory is read in 64-byte blocks by its own
hart through the tile port and by the harts of partitions 0, 2 and 3
through tile 5's router port. Tiles 4, 6 and 7 are idle. In the AXI
scenario every hart reads 64-byte blocks of its own DRAM area. The rates of
the two scenarios are listed in the following table, with the bucket enable
bit (bit 31) set in each.

===========================  ==========  ==========  ==========  ==========
Setting                      P0          P1          P2          P3
===========================  ==========  ==========  ==========  ==========
Bank: MESH_RATE              0x0020      0x0020      0x0010      0x0008
Bank: PORT_RATE, PORT_BURST  not used    0x0080, 16  not used    not used
Bank: words served a cycle   0.667       0.5         0.333       0.167
AXI: MESH_RATE               0x0030      0x0024      0x0018      0x000C
AXI: AXI_QUOTA               26          19          13          6
AXI: reads served a cycle    0.125       0.094       0.0625      0.031
===========================  ==========  ==========  ==========  ==========

The bank scenario loads tile 5's router port with 0.73 response flits per
cycle. The AXI scenario uses 62.5% of the R channel, and row 0's response
link carries 0.625 flits per cycle.

Each hart taking part keeps two 512-byte vector loads (sixteen 64-byte
reads) in flight and counts the reads it completes in each 4,096-cycle
window of a common time base, which it derives from mtime and its own
mcycle. The eight reads of a load are credited when a reduction over it
completes, and a credit that spans a window boundary is split in proportion
to the time on each side. In the AXI scenario the share of partition p in a
window is its completed reads divided by those of all partitions. In the
bank scenario that count is off by up to one read per hart and window,
which is several percent of the smallest share, so the share is counted at
tile 5's banks instead: the words they read from the area for partition p,
as the bank trace (Section 17.2) reports them, divided by all such words,
in 4,096-cycle windows counted from reset. The share must differ from the
programmed share by at most 5% of the programmed share in every window
from the third to the tenth.

For the latency target, hart 0 alone in partition 0 is the victim. It reads
one 64-byte block at a time, 256 cycles apart so that its bucket never holds
a read, and measures each read from the mcycle before it to the mcycle after
a reduction over the block has completed. It takes 64 reads with the other partitions idle, then
starts the aggressors of the scenario, waits 8,192 cycles and takes 64 more.
The worst latency under load must be at most twice the worst unloaded
latency. In the bank scenario the victim reads tile 5's memory, and in the
AXI scenario it reads DRAM.

make svc runs the programs on the cluster and prints the shares of every
window and both worst latencies. make svc-model runs them on the model,
whose mcycle counts instructions, so its figures are not measurements.

12 AXI master
=============

nk_axi takes DRAM requests from its four row ports, each a mesh link pair
(Section 6.3) on the west port of the router at column 0. It sorts requests
into one queue per partition, checks them against the windows of their
partition, and issues them on the AXI4 port under a deficit round robin
weighted by WEIGHT and counted in AXI beats.

A request becomes one burst. A request of 32 bytes or fewer is one beat at
the 32-byte aligned address, and a 64-byte request is two beats. A write
drives WSTRB with the enabled bytes. Each burst gets one ID from a pool of 64,
which returns to the pool when the burst's response completes. A partition
holding AXI_QUOTA IDs issues nothing more until one returns. While the pool is
empty every request waits in its queue, and backpressure reaches the mesh
through credits. A request whose 64-byte block matches a burst in flight of
any partition waits at the head of its queue until that burst completes,
unless both are reads. Reads of one block can therefore be in flight
together, while two accesses to one block of which one is a write are
never in flight together, and the one that issues first completes before
the other starts. Of two such requests of different partitions that are
both still queued, either can issue first. A read also waits for
every write to its block that was queued before it and has not issued yet,
so a stream of reads cannot hold a write back. Requests of one partition
are issued in arrival order.

Read data may arrive interleaved between IDs and in any order. nk_axi
reassembles each burst and sends its DATA response on the port of the
requester's row. A write is answered with an ACK after its B response. An
SLVERR or DECERR response, in any beat, makes the response status BUS with
zero data, and a request blocked by the window check is answered with status
ACCESS without an AXI transaction. Both are reported to nk_part.

12.1 nk_axi ports
-----------------

nk_axi is placed once, west of column 0, and connects to the west port of
the router of every row. Row r uses slice r of every per-row vector. The
ports are listed in the following table. The m_axi ports are those of
Section 2.1 with the same names, and the error report port is that of
Section 11.5.

=====================  =====  =======  ==============================================================
Port                   Dir    Width    Description
=====================  =====  =======  ==============================================================
clk_i                  in     1        Functional clock
rst_ni                 in     1        Synchronized reset, active low
cfg_i                  in     2250     Configuration bus from nk_part, registered once inside
in_flit_valid_i        in     4        Flit from the router of row r
in_flit_i              in     4x143    The flit
in_credit_valid_o      out    4        Credit returned to the router of row r
in_credit_vc_o         out    4x2      VC {vnet, vc} of the credit
out_flit_valid_o       out    4        Flit to the router of row r
out_flit_o             out    4x143    The flit
out_credit_valid_i     in     4        Credit from the router of row r
out_credit_vc_i        in     4x2      VC {vnet, vc} of the credit
m_axi_*                                AXI4 master, Section 2.1
err_valid_o            out    1        Error report valid, held until err_ready_i
err_ready_i            in     1        Report taken
err_kind_o             out    2        WINDOW or BUS
err_op_o               out    4        Operation of the request
err_node_o             out    5        Source node {y, x code}
err_part_o             out    2        Partition of the request
err_addr_o             out    40       Address of the request
busy_o                 out    4        Bit p: a request of partition p is held anywhere in nk_axi
=====================  =====  =======  ==============================================================

12.2 nk_axi operation
---------------------

Every request flit enters the four-flit ejection buffer of its VC. The
flits of a request are taken from there without an assembly stage: each row
offers at most one head or single flit per cycle, alternating between its
VCs when both have one, and offers it only to a partition whose queue has
room. Each partition queue holds two requests. The queues take at most two
offers per cycle in all, for two different partitions. The first offer
taken is one to an empty queue if a row has one, and both are chosen in
rotating order among the rows, starting after the row taken last. Issue
takes at most one request per cycle, so under load every queue refills
before its partition's next turn. When the head of a write of several flits
is taken, its queue entry becomes the destination of the body flits, which
follow from the ejection buffer one per cycle per row as they arrive. Such
a write can issue once its tail flit is in the entry.

A row returns at most one credit per cycle, in rotating order among the
VCs that are owed one, in the cycle after a flit leaves the ejection buffer
at the earliest. Flits of the response vnet are never addressed to nk_axi.
One that arrives is dropped, and its credit is returned in the same way.

A request entering its queue is checked against the windows of its
partition and compared with every burst in flight where the request or the
burst is a write. The comparison uses a 12-bit fold of the block address
(address bits 17:6 XOR 29:18 XOR 39:30), so a request waits for every such
burst to its own block and also for any such burst to another block with
the same fold. A read entering its queue is also compared, by its whole
block address, with every write that waits in a queue, is not answered
with ACCESS and does not issue in that cycle. The wait set then only shrinks as bursts complete and queued
writes issue, or grows when a burst to the same block issues where the
request or that burst is a write. A queued write that issues turns the
reads waiting for it into reads waiting for its burst.

The issue arbiter grants at most one request per cycle, read or write. A
partition can issue when its head waits for no burst, it holds fewer IDs
than AXI_QUOTA, an ID is free, the AXI channel it needs has space, and, for
a write of several flits, its tail has arrived. Each partition has a
deficit counter in beats. A partition may issue while its counter is above
zero, and the issue subtracts the burst length, so the counter may end at
-1. When no partition that can issue has a counter above zero, every
partition adds its WEIGHT, up to a limit of twice its WEIGHT, in the same
cycle as the next grant. A partition with no request in its queue and no
head flit waiting in an ejection buffer has its counter cleared. The
arbiter stays with the partition it granted while that partition's counter
is above zero, and otherwise moves on in rotating order.

A burst issues as described in Section 12. WSTRB holds exactly the enabled
bytes of the request, and a write of 32 bytes or fewer is one beat with the
strobes in the half of the beat that its address selects. ARPROT is 3'b110
for FETCH and 3'b010 otherwise, and AWPROT is 3'b010. The R and B channels
are ready from the second cycle after reset ends.

An issued burst holds its ID until the last flit of its response has left
nk_axi. Its 64-byte block stops holding other requests in the cycle after
its last R beat or its B response is received. Read data is kept per ID and
beat in a 128 x 256-bit buffer. Each row has one response packetizer, which
sends one flit per cycle when the row's credit allows.

A request is answered with status ACCESS, without an AXI transaction, when
its operation is not READ, FETCH or WRITE, its size code is above 6, its
address is below the DRAM base, no window of its partition permits it, or
it has several flits and is not a WRITE of 16 to 64 bytes. Such a request
takes an ID from the pool and from its partition's quota like any other,
and returns it when its response has been sent, but it never holds another
request. Its body flits, if any, are taken from the ejection buffer and
discarded. AXI_QUOTA is never 0 (Section 4.3), so every queued request
issues in turn.

Every ACCESS response is reported as a WINDOW error and every BUS response
as a BUS error, once. The four rows share one report register, and the last
flit of an error response waits until its report has been taken, so reports
are never dropped inside nk_axi.

busy_o[p] is high while a head flit of partition p waits in an ejection
buffer, a request of p is in its queue, or p holds an ID.

12.3 nk_axi limits
------------------

A write to a block that only reads are reaching waits for the bursts that
were in flight to its block (or its fold) when it entered its queue, and
for no burst that issues later, because every later read of the block waits
behind it. Let the AXI slave answer every burst within L cycles of its
address handshake, with the R channel never idle while a beat is ready, and
let N be the number of bursts in flight to the block when the write enters
its queue (at most 64). When nothing else competes at the issue arbiter, the
write is answered on its row within 2L + 2N + 32 cycles of being sent by
its requester. make test-axi checks this bound in its read_stream scenario,
taking N as 64.

The two partitions of one VC level share the ejection buffer of each row. A
partition that cannot issue (at its quota, behind a held block, or below the
other partitions' share) fills its queue, and its next head then waits at
the front of the ejection buffer, where it also stops the other partition of
its level in that row. The safety partition should therefore be alone on its
VC level, and the NI regulators are expected to keep each partition's
arrival rate within its share.

Partitions that share a row and a VC level therefore share the ID pool as
that row's ejection buffer lets them. While one of them waits at its quota,
the other takes new requests from that row only as fast as the first gets
IDs back and its waiting heads move on, so each ends up holding IDs in the
proportion of the requests that it presents on the row. Such partitions can
expect to reach their quotas together, and the pool to fill, when every
partition's quota is the same number of IDs for each of its requesting
tiles and every tile keeps at least that many requests waiting. Otherwise a
partition can stay below its quota for as long as the other keeps requests
waiting at its own, and the pool is not guaranteed to fill. The program
part_axi_ids_spread checks the first case on the cluster (make test-top),
with four IDs for each tile.

13 Lane health monitor
======================

nk_lhm tests the 80 lanes of the cluster (five slots in each of the 16
tiles, spares included) while they are idle, with stored patterns whose
results are known, and replaces a lane that has worn out with the spare of
its tile. It
follows the monitoring unit of Continuous Reliability Monitoring Using
Adaptive Critical Path Testing (the sections on the monitoring architecture
and on adaptive test scheduling): a pattern repository, a test control that
injects patterns through an input multiplexer in front of the unit under
test, a selectable test clock, a compare against the expected result, and a
history table of every test with its time stamp, pattern, clock step, result
and temperature. The interval between tests and the number of patterns per
test adapt to past results, as the abstract of that document describes.

A test of one lane is called a visit. nk_lhm scans the lanes in a fixed
circular order and starts a visit on the first lane whose interval has run
out. For the visit it requests a clock step for clk_test_i and a temperature
sample, streams each pattern over the test bus to the lane's test register,
and arms the test. The lane starts the test in an idle cycle, runs its ALU or
MAC on clk_test_i, compares the result in the tile and answers pass or fail.
A fail is retested at the nominal step, and a fail confirmed there moves the
lane's logical index to the spare slot of its tile. Every answer is written
to a 256-entry history table, which nk_lhm drains into a ring buffer in the
safety partition's memory with 16-byte WRITE requests through its own mesh
port at (5, 1).

The lane's test register, input multiplexer, idle counter and compare are
built in the lane. The fence of a tile is sequenced by nk_xlane_spare, which
stops nk_vseq, has nk_xlane copy the slice and switches the lane map
(Section 13.9). nk_tile registers the test bus and the answers once each
way, and nk_lhm is placed in nk_cluster on the east port of row 1.

13.1 Ports
----------

nk_lhm is placed east of row 1 at x code 5. Its ports are listed in the
following table. Per-tile vectors hold tile t in slice t.

=====================  =====  =====  ==============================================================
Port                   Dir    Width  Description
=====================  =====  =====  ==============================================================
clk_i                  in     1      Functional clock
rst_ni                 in     1      Synchronized reset, active low
reg_valid_i            in     1      Register access from nk_part (lhm_reg_valid_o), held until reg_ready_o
reg_write_i            in     1      The access is a write
reg_addr_i             in     16     Byte offset in the configuration space (0x8000 to 0xFFFC)
reg_wdata_i            in     32     Write data
reg_wstrb_i            in     4      Byte strobes of a write
reg_ready_o            out    1      Access done this cycle
reg_rdata_o            out    32     Read data, with reg_ready_o
reg_err_o              out    1      With reg_ready_o: the access is refused or the offset is not mapped
cfg_i                  in     2250   Configuration bus (Section 11.1), registered once inside
mtime_i                in     64     mtime of nk_part
hold_i                 in     1      Partition hold (lhm_hold_o of nk_part)
held_o                 out    1      Held, with no history write outstanding
irq_set_o              out    5      One-cycle pulses setting IRQ_STATUS bits 5:1 (bit 0 FENCED, 1 EXHAUSTED,
                                     2 HIST, 3 SPARE_BAD, 4 UNTESTED)
hist_rdptr_i           in     32     HIST_RDPTR of nk_part
hist_wrptr_o           out    32     HIST_WRPTR, to nk_part
in_flit_valid_i        in     1      Flit from the router east port of row 1
in_flit_i              in     143    The flit
in_credit_valid_o      out    1      Credit returned to the router
in_credit_vc_o         out    2      VC {vnet, vc} of the credit
out_flit_valid_o       out    1      Flit to the router
out_flit_o             out    143    The flit
out_credit_valid_i     in     1      Credit from the router
out_credit_vc_i        in     2      VC {vnet, vc} of the credit
clk_step_req_o         out    1      Clock step request (Section 13.6)
clk_step_o             out    4      Requested step, 0 is nominal
clk_step_ack_i         in     1      Step acknowledge
temp_req_o             out    1      Temperature sample request (Section 13.6)
temp_valid_i           in     1      Sample valid, one cycle
temp_code_i            in     8      Temperature code
tst_valid_o            out    1      Test bus command (Section 13.7)
tst_cmd_o              out    2      0 WORD, 1 ARM, 2 ABORT
tst_tile_o             out    4      Tile of the command
tst_slot_o             out    3      Lane slot of the command, 0 to 4
tst_word_o             out    3      Word code of a WORD command
tst_data_o             out    64     Pattern word of a WORD command
tst_idle_o             out    8      IDLE_CYCLES, static between register writes
tst_done_i             in     16     Answer of tile t, one cycle
tst_result_i           in     16x2   With tst_done_i: 0 PASS, 1 FAIL, 2 ABORTED
map_req_o              out    16     Lane map request to tile t (Section 13.9)
map_copy_o             out    1      Copy the VRF slice of map_from_o to map_to_o before the switch
map_from_o             out    3      Slot whose contents move
map_to_o               out    3      Slot that receives them
map_o                  out    12     New lane map, logical lane l in bits 3l+2:3l
map_ack_i              in     16     Acknowledge of tile t
=====================  =====  =====  ==============================================================

Every output is driven from a flip-flop. clk_step_ack_i, temp_valid_i,
temp_code_i, tst_done_i, tst_result_i and map_ack_i are registered before
use, so each adds one cycle to its handshake. The register bus and the mesh
link follow Sections 11.7 and 6.3. While rst_ni is low, reg_ready_o, held_o,
irq_set_o, in_credit_valid_o, out_flit_valid_o, clk_step_req_o, temp_req_o,
tst_valid_o and map_req_o are low and map_o holds the identity map.

13.2 Registers
--------------

The registers of nk_lhm are reached through nk_part's configuration port at
the offsets in the following table. The rules of Section 4.1 apply. A write
that the table marks as refused has no effect and is answered SLVERR, and so
is an access to an offset of the range that is not listed.

===================  ==================  ====  ==========  ================================================================
Offset               Name                Type  Reset       Description
===================  ==================  ====  ==========  ================================================================
0x8000               CTRL                RW    0           Bit 0 TEST_EN: visits start and the tick counter runs; bit 1
                                                           UT_IE: untested reports raise UT_IRQ and UNTESTED
0x8004               STATUS              RO    0           Bit 0 a visit is running; bit 1 a lane map request is with a tile;
                                                           bit 2 lane records are being written (Section 13.4); bit 3
                                                           UT_IRQ, UT_IE set and a UT_LANES bit set; bit 4 a retest is
                                                           pending (Section 13.4); bits 11:8 the step clk_test_i was last
                                                           acknowledged at
0x8008               PAT_COUNT           RW    0           Bits 7:0 patterns in the repository (Section 13.3)
0x800C               TICK                RW    0x3FF       Bits 15:0 cycles per scheduler tick minus one
0x8010               INTERVAL            RW    0x1004      Bits 4:0 IVL_MIN, bits 12:8 IVL_MAX, exponents of the interval in ticks
0x8014               DEPTH               RW    0x300       Bits 2:0 DEPTH_MIN, bits 10:8 DEPTH_MAX, exponents of the patterns per visit
0x8018               CLEAN               RW    4           Bits 3:0 clean visits before the interval doubles (0 acts as 1)
0x801C               IDLE                RW    16          Bits 7:0 IDLE_CYCLES, idle cycles a lane needs before a test starts
0x8020               TIMEOUT             RW    0x400       Bits 15:0 cycles from ARM until nk_lhm sends ABORT
0x8024               STEPS               RW    0           Bits 4s+3:4s step s of the step list (s = 0 to 3); bits 17:16 list
                                                           length minus one
0x8028               TILE_EN             RW    0xFFFF      Bit t: the lanes of tile t are scheduled
0x802C               VISITS              RO    0           Visits started, wrapping at 2^32
0x8030               SKIPS               RW    0           Visits ended by an ABORTED answer, saturating; a write clears it
0x8034               UNTESTED            RW    4           Bits 2:0 UT_VISITS, visits in a row ended by an ABORTED answer
                                                           before a lane is reported untested; 0 turns the report off
0x8038               REPO_STATUS         RO    0           Image check of Section 13.3: bit 0 CHECKING, bit 1 OK, bit 2
                                                           MISMATCH, bit 3 REFUSED; with MISMATCH, bits 15:8 the pattern
                                                           and bits 24:16 the word address of its control word, modulo
                                                           512
0x8040+4t            LANE_CFG[t]         RW    0x688       Lane map and slot sets of tile t (Section 13.9)
0x8080               HIST_CTRL           RW    0           Bit 0 DRAIN_EN: the history table drains into the ring
0x8084               HIST_STATUS         RO    0           Bits 8:0 entries in the table; bits 14:12 writes outstanding; bit 16
                                                           ERR, cleared by writing one to it
0x8088               HIST_BASE_LO        RW    0           Ring base address bits 31:4 in bits 31:4; bits 3:0 read zero
0x808C               HIST_BASE_HI        RW    0           Ring base address bits 39:32 in bits 7:0
0x8090               HIST_SIZE           RW    0           Bits 23:0 ring size in entries
0x8094               HIST_WRPTR          RW    0           Bits 23:0 next ring entry nk_lhm writes; see Section 13.10
0x8098               HIST_RDPTR          RO    0           HIST_RDPTR of nk_part (Section 5.1)
0x809C               HIST_DROP           RW    0           Passes dropped from the table, saturating; a write clears it
0x80A0+4r            UT_LANES[r]         W1C   0           Untested lanes (r = 0 to 3): bit 8j+s is slot s of tile 4r+j;
                                                           bits 8j+7:8j+5 read zero
0x9000+8w            REPO_LO[w]          RW    -           Repository word w (0 to 511), bits 31:0
0x9004+8w            REPO_HI[w]          RW    -           Repository word w, bits 63:32
0xA000+0x20t+4s      LANE_INFO[t][s]     RO    -           Record of slot s (0 to 4) of tile t: bits 4:0 interval exponent,
                                                           bits 10:8 depth exponent, bits 15:12 clean visits, bits 23:16
                                                           next pattern index, bits 26:24 visits in a row ended by an
                                                           ABORTED answer
===================  ==================  ====  ==========  ================================================================

The register details that the table leaves open are listed in the following
table.

===================================  ==============================================================
Case                                 Outcome
===================================  ==============================================================
Write of PAT_COUNT                   Waits until no visit runs and the records written after reset
                                     are done, then resets the next pattern of every lane to
                                     pattern 0, drops a pending retest and takes the new count. Once
                                     the records written after reset are done, reg_ready_o answers
                                     it at most 91 cycles after the latest of these events at the
                                     nk_lhm ports: the write on reg_valid_i, the last tst_done_i of
                                     a visit that runs, the fall of clk_step_ack_i that returns that
                                     visit to step 0, and the fall of map_ack_i that ends an earlier
                                     lane map request when the visit fences a lane. The image check
                                     of Section 13.3 starts in the next cycle
Write of REPO_LO[w]                  Held in a staging register; nothing is written to the RAM
Write of REPO_HI[w]                  Writes word w as REPO_HI data over the staged REPO_LO data
Repository write while PAT_COUNT     Refused
is not zero, or with a byte strobe
clear
Read of REPO_LO[w] or REPO_HI[w]     The RAM word, read when no visit is reading the repository
Write of LANE_CFG[t]                 Checked as in Section 13.9; answered after tile t has
                                     acknowledged the new map, or at once if the map is unchanged
Read of LANE_INFO                    Waits for a cycle in which the scan does not read the records
Write of HIST_WRPTR while DRAIN_EN   Ignored, answered OKAY
is set or a write is outstanding
Write of INTERVAL, DEPTH, CLEAN      Takes effect at the next record that is read; stored records
                                     are clamped to the new bounds when used
Write of UT_LANES[r]                 Clears the bits written as one. A report in the same cycle sets
                                     its bit, so no report is lost
===================================  ==============================================================

Reads of RO registers and writes to them follow Section 4.1. HIST_RDPTR and
STATUS bits 11:8 are sampled when the read is answered.

13.3 Pattern repository
-----------------------

The repository is 512 words of 64 bits (4 KiB) in a single-port RAM. It is
loaded through REPO_LO and REPO_HI after manufacturing test and again
whenever software replaces the patterns. Its contents survive reset, but
PAT_COUNT is zero after reset, so no visit starts until software writes the
count again. To load it, software writes PAT_COUNT zero, writes every word as
REPO_LO then REPO_HI, and writes PAT_COUNT last.

Patterns lie back to back from word 0, each two to eight words long. The
first word of a pattern is its control word. It is followed by the operands
that its control word names, in the order A, B, C, D, then by the expected
result E0, a second expected result E1 if named, and a position word F if
named. The control word is listed in the following table.

=====  ========  ======================================================================
Bits   Field     Description
=====  ========  ======================================================================
6:0    OP        Operation, an NK_ALU or NK_MAC code of nk_lane.vh
7      UNIT      0 ALU, 1 MAC
9:8    SEW       Element width (0 8-bit, 1 16-bit, 2 32-bit, 3 64-bit)
11:10  VXRM      Rounding mode
12     HAS_A     Word A follows (vs2 operand)
13     HAS_B     Word B follows (vs1 or scalar operand)
14     HAS_C     Word C follows (old vd, or the accumulator)
15     HAS_D     Word D follows (second accumulator word of a widening operation)
16     HAS_E1    A second expected result word follows E0
17     SAT       Expected saturation flag
20:18  PART      Part of the source that a widening, narrowing, extension or widening
                 reduction operation reads, as in the micro-operation (Section 13.8)
21     HAS_F     A position word F follows the expected results
23:22  -         Zero
31:24  MASK      v0 bits of the word's elements, element i in bit i
39:32  INDEX     Index of the pattern in the image
47:40  COUNT     Number of patterns in the image
63:48  SEED      Seed of the operands that the pattern does not store, or zero
=====  ========  ======================================================================

A pattern is therefore 2 + HAS_A + HAS_B + HAS_C + HAS_D + HAS_E1 + HAS_F
words long. Pattern i starts at the word after the end of pattern i - 1,
and PAT_COUNT patterns are in use, so the repository holds up to 255
patterns. nk_lhm reads the HAS fields, INDEX, COUNT and SEED, and the fields
in bits 31:0 and the position word are for the lane.

An operand that is not named is zero when SEED is zero. Otherwise nk_lhm
generates it, so that a pattern of random operands takes only its control
word and expected results. The generator starts from the word {SEED, SEED
XOR 0x9E37, NOT SEED, SEED XOR 0x79B9} (16 bits each, SEED in bits 63:48)
and takes one xorshift step per operand in the order A, B, C, D, named or
not: x = x XOR (x << 13), then x = x XOR (x >> 7), then x = x XOR (x << 17),
on 64 bits. Operand k (A is 0) that is not named is the value after step
k + 1.

The position word places the test word in a micro-operation as nk_vseq
would issue it. Without one, the test runs word 0 of logical lane 0 with
every element in the body and enabled and vm clear. Its fields are listed
in the following table.

=====  ========  ======================================================================
Bits   Field     Description
=====  ========  ======================================================================
7:0    EN        Element enables of the word, element i in bit i
8      VM        vm of the micro-operation
15:9   MIDX      Mask index, the lane-local element index of element 0 of the word
17:16  LANE      Logical lane, which vid.v and the reduction seed see
24:18  LO        First element of the body (0 to 64)
31:25  HI        Element after the last of the body (0 to 64)
63:32  -         Zero
=====  ========  ======================================================================

The fields must be those that nk_lane_issue forms for a real micro-operation,
because the expected results are computed from the architectural body,
mask and lane. EN, LO, HI and MIDX count elements of the word at the
element width that the following table gives for each kind of operation,
and n is the number of such elements in the word.

======================================================  ===================  ==========
Operation                                               Element width        n
======================================================  ===================  ==========
Widening add and subtract (WADDU to WSUBW)              2 x SEW (result)     32 / SEW
Narrowing shift and clip (NSRL, NSRA, NCLIPU, NCLIP)    2 x SEW (source)     32 / SEW
Widening reduction (WREDSUMU, WREDSUM)                  2 x SEW (sum)        32 / SEW
Mask logical operation (MAND to MXNOR)                  1 bit                64
Every other operation, MAC widening and extension       SEW                  64 / SEW
======================================================  ===================  ==========

Element i of the word is in the body when LO <= i < HI. EN bit i enables
element i, and the lane does not read bits n to 7. EN holds bits 0 to 7 of
the body, ANDed with MASK unless VM is set or the operation reads v0 as data
(ADC, SBC, MADC, MSBC, MERGE). Element i of a narrowing operation is source
element i, whose result is narrow element i of the upper half of the result
word. Element i of a widening reduction adds element n x PART + i of A. A
mask logical instruction is always unmasked, so its VM is set, and the lane
does not read its EN, which holds bits 0 to 7 of the body. MIDX is the
lane-local index of element 0 of the word at the same width. It is a
multiple of n and at most 128 - n, so the v0 window and the mask bits of a compare lie
inside the lane's 128 bits of one mask register. The highest values are
those of the last word of a register group, for example MIDX 120 at SEW 8
and MIDX 64 for the second word of a mask logical operation.

A pattern must also name an operation, element width and part that nk_vseq
issues, because nothing else defines its result. The combinations are
listed in the following table. Every other combination, a divide or
remainder, and a code that nk_lane.vh does not define are refused by the
image check below.

=====  ======================================================  ==============  ==========
UNIT   OP                                                      SEW             PART
=====  ======================================================  ==============  ==========
ALU    ADD to SGT, SADDU to SSRA, MAND to MXNOR, REDSUM to     8 to 64         0
       REDMAX
ALU    WADDU to WSUBW, NSRL, NSRA, NCLIPU, NCLIP, WREDSUMU,     8 to 32         0 or 1
       WREDSUM
ALU    ZEXT2, SEXT2                                            16 to 64        0 or 1
ALU    ZEXT4, SEXT4                                            32 or 64        0 to 3
ALU    ZEXT8, SEXT8                                            64              0 to 7
MAC    MUL, MACC, NMSAC, MADD, NMSUB                           8 to 64         0
MAC    MULH, MULHU, MULHSU, WMULU to WMACCUS, SMUL             8 to 32         0
=====  ======================================================  ==============  ==========

Once a new PAT_COUNT is taken, nk_lhm checks the image against it. It reads
the control word of pattern i at the word after the end of pattern i - 1,
starting with pattern 0 at word 0, two cycles per pattern. Pattern i matches
when its INDEX is i, its COUNT equals PAT_COUNT, it ends at or below word
511 and its UNIT, OP, SEW and PART are a combination of the table above. The
check stops at the first pattern that does not match and sets MISMATCH,
together with REFUSED when only the combination is wrong, or sets OK after
pattern PAT_COUNT - 1. Visits start only while OK is set, so nk_lhm never
tests from an image whose count differs from PAT_COUNT, whether the count is
too small or too large. A write of PAT_COUNT zero clears OK, MISMATCH and
REFUSED. Repository writes are refused while PAT_COUNT is not zero, so the
image cannot change under a check that has passed. Software that loads the
repository polls REPO_STATUS after writing PAT_COUNT.

13.4 Scheduling
---------------

Every lane (t, s) has a record in a 128 x 64 register file, at address
8t + s. It holds the tick of the lane's last visit, its interval exponent k,
its depth exponent d, its count of clean visits, its next pattern (index
and word address) and its count of visits in a row that ended by an
ABORTED answer, saturating at 7. A lane's interval is 2^k ticks and its depth is 2^d
patterns per visit, both clamped to their bounds when used: k to IVL_MIN to
IVL_MAX and d to DEPTH_MIN to DEPTH_MAX, with the maximum applying if a
maximum is set below its minimum. A visit tests min(2^d, PAT_COUNT) patterns.

The tick counter is 32 bits wide. It advances once every TICK + 1 cycles
while TEST_EN is set and holds otherwise. A lane is due when the tick count
minus its last tick, modulo 2^32, is at least 2^k. A lane is eligible when
TILE_EN has its tile and its slot is in none of the FENCED, UNUSABLE and
WORN sets of LANE_CFG.

While TEST_EN is set, PAT_COUNT is not zero, no visit runs and the history
table has at least two free entries, the scan evaluates one record every
three cycles in the order tile 0 slot 0 to slot 4, tile 1 slot 0 and so on,
wrapping after tile 15 slot 4. The first lane read that is due and eligible starts a visit,
and when the visit ends the scan continues with the lane after it. The due
lanes are therefore tested in round-robin order, except for a pending
retest.

A retest whose answer is ABORTED (Section 13.5) stays pending. While it is
pending the scan reads only that lane's record and starts a retest visit as
soon as a visit may start, ahead of every other due lane and without
waiting for the lane's interval. A retest visit takes no entry of the step
list. It sends the pending pattern at step 0, and its answer is handled as
the retest of step 4 of Section 13.5, so a FAIL there confirms the fail and
fences the lane. An ABORTED answer leaves the retest pending, and the lane's
own test register waits for its next idle period. A pending retest is
dropped when its lane is found out of the schedule and by a write of
PAT_COUNT. Note that while a lane with a pending retest stays busy no other
lane is visited, and the untested report then covers the other lanes. A record read for a lane
that is not eligible has its last tick set to the current tick, so a lane
that returns to the schedule waits one interval.

When a visit ends its record is written with the current tick as the last
tick and with the following changes, where k and d are the clamped values.

=================================  ==================================================================
Outcome                            Record change
=================================  ==================================================================
Clean: every pattern passed        Clean count plus one. When it reaches CLEAN: k + 1 up to IVL_MAX,
                                   d - 1 down to DEPTH_MIN, clean count zero
Fail: any FAIL answer, whether or  k - 1 down to IVL_MIN, d + 1 up to DEPTH_MAX, clean count zero
not the retest confirms it
Skip: an ABORTED answer and no     k, d and clean count kept, aborted count plus one
FAIL
Retest visit                       k, d, clean count and aborted count kept
=================================  ==================================================================

A clean or fail visit sets the aborted count to zero.

The interval thus halves after a fail and doubles after CLEAN clean visits,
and the depth moves the other way, so a lane whose margin shrinks is tested
more often and with more patterns. The next pattern is the one after the
last pattern that was answered PASS or FAIL, wrapping to pattern 0 after
pattern PAT_COUNT - 1, so an aborted pattern is tried again at the next
visit.

A lane whose wear is unknown because it has not been idle long enough to
test is reported to the safety partition as untested. When a visit starts
while UT_VISITS is not zero, the lane's aborted count plus one is at least
UT_VISITS and the lane's UT_LANES bit is clear, an ABORTED answer to that
visit (not to a retest) logs an untested entry (Section 13.10) and sets the
bit. The lane is reported again only after software has cleared the bit.
UT_IRQ in STATUS is set while UT_IE and any UT_LANES bit are set. UNTESTED
pulses on irq_set_o in the cycle after UT_IRQ rises, and in the cycle after
every later report sets a UT_LANES bit while UT_IRQ stays set. Every
report made while UT_IE is set therefore sets UNTESTED in IRQ_STATUS
(Section 4.4), and so does setting UT_IE while a UT_LANES bit is set. The
safety partition's handler clears UNTESTED through SAFE_CLEAR and learns the
lane from the history entry. UT_IE is clear after reset, so the report
changes no state that a program can see unless software enables it.

After reset nk_lhm writes every record with last tick 0, k = 16, d = 0, clean
count 0, next pattern 0 and aborted count 0, which takes 80 cycles. A write of PAT_COUNT
resets the next pattern of every record in the same way and keeps the other
fields. STATUS bit 2 is set while either runs, and the scan waits for it.

13.5 Visits
-----------

A visit runs the following steps.

1. nk_lhm takes the next entry of the step list as the test step, starting
   with entry 0 after reset, and increments VISITS. It
   requests a temperature sample and, if clk_test_i is not already at the
   test step, the step. Both handshakes run together and both must end before
   the first pattern is armed.
2. For each pattern it reads the repository and sends one WORD command per
   pattern word, then ARM, and waits for the answer. If no answer has come
   TIMEOUT cycles after the ARM, it sends ABORT and waits for the answer.
3. A PASS answer is logged and the next pattern follows. After the last
   pattern the visit ends.
4. A FAIL answer is logged. The same pattern is retested once at step 0: the
   step is requested if needed, the pattern is sent again and armed. The
   retest answer is logged with the retest flag. If it is FAIL the fail is
   confirmed and the lane is fenced (Section 13.9). In both cases the visit
   ends.
5. An ABORTED answer ends the visit and adds one to SKIPS. It is logged
   only as an untested report (Section 13.4).
6. When the visit ends and clk_test_i is not at step 0, nk_lhm requests
   step 0. The record is written once the step is back.

Every entry of a visit carries the temperature sample of that visit. A
retest is not retested again. An ABORTED retest ends the visit as a fail
and leaves the retest pending (Section 13.4).

13.6 Clock step and temperature handshakes
------------------------------------------

nk_lhm sets clk_step_o and then raises clk_step_req_o, and keeps both stable
until clk_step_ack_i is high. The clock controller switches clk_test_i to the
step and then raises clk_step_ack_i. nk_lhm then drops clk_step_req_o, two
cycles after the acknowledge rises, and the controller drops clk_step_ack_i. A
new request starts only after the acknowledge has dropped. Step 0 is the
nominal frequency, and steps 1 to 15 are faster test frequencies that the
clock controller defines. nk_lhm arms a test only while no step request is
pending and the acknowledge is low, so a lane moves to clk_test_i only after
the acknowledge. clk_i never changes. clk_test_i runs at the last acknowledged
step, step 0 after reset, while TEST_EN is set or a visit runs, and may stop
otherwise. After a reset that ends a lane test, clk_test_i must be low once
before it stops high, because the lane's test clock gate keeps its enable
until then and holds the lane's clock high.

nk_lhm raises temp_req_o and holds it until temp_valid_i is high for one
cycle with temp_code_i. It then drops temp_req_o, two cycles after the
pulse, for at least one cycle. The sensor answers each rising edge of
temp_req_o with exactly one pulse. temp_valid_i outside a request is
ignored.

13.7 Test bus
-------------

The test bus carries commands from nk_lhm to every tile. Each tile compares
tst_tile_o with its own number and passes a command for it to the lane in
slot tst_slot_o. The commands are listed in the following table.

=======  ================================================================================
Command  Meaning
=======  ================================================================================
WORD     Load tst_data_o into the test register word named by tst_word_o. A CTRL word
         also clears every other word of the test register
ARM      Start the test held in the test register as soon as the lane allows it
ABORT    Withdraw an ARM whose test has not started or has yielded
=======  ================================================================================

The word codes are listed in the following table.

====  ====  ===============================
Code  Word  Content
====  ====  ===============================
0     CTRL  Control word (Section 13.3)
1     A     Operand A
2     B     Operand B
3     C     Operand C
4     D     Operand D
5     E0    Expected result
6     E1    Second expected result
7     F     Position word
====  ====  ===============================

A command is valid for one cycle. nk_lhm sends every word of a pattern
once before its ARM, first the stored words in repository order and then
the generated operands of a seeded pattern in the order A to D. It
addresses one lane between an ARM and its answer and sends at most one
ABORT per ARM. Every ARM gets exactly one answer from the tile, a
one-cycle pulse on tst_done_i[t] with tst_result_i: PASS or FAIL for a test
that ran, ABORTED for one withdrawn before it started or after it yielded
(Section 13.8). An ABORT that reaches a running test is answered ABORTED if
that test then yields, and has no effect if it completes. An ABORT with no
ARM has no effect. A tile may add register
stages to the bus and to the answer, because nk_lhm waits for the answer and
not for a fixed latency.

13.8 Test in the lane
---------------------

The lane owns the idle counter, the test start, the clock switch and the
compare. The idle counter counts consecutive cycles in which the ALU and
the MAC hold no micro-operation and no pass of a multi-pass multiply and no
work is pending for the lane. Work is pending for a mapped slot while a
micro-operation is presented at either unit or waits in the array's port
registers for it, while nk_vseq holds a vector instruction in its queue or in
flight (busy_o of nk_vseq), and while the core presents a vector instruction
to nk_vseq. The spare slot never has work pending. Any such activity clears
the counter. It saturates at 255.

An armed lane starts the test in a cycle in which the idle counter is at
least tst_idle_o, the ALU and the MAC hold nothing and no work is pending.
A test therefore never takes a cycle from an operation waiting to start and
never lands between the passes of a multi-pass multiply. From the next
cycle the lane keeps alu_ready_o and mac_ready_o low until the test ends.
The test then runs these steps:

1. The test register drives the input multiplexer of the ALU and the MAC.
   The operands are held still for the whole test.
2. The lane raises the test select of the unit's clock selector. The
   selector stops clk_i to the units and then passes clk_test_i, each side
   through its own two-flop synchronizer, so no clock pulse is cut short.
   On the first edge of clk_test_i the unit named by UNIT takes the
   pattern, and a multi-pass multiply takes its further passes on the next
   edges. The result and the saturation flag are captured in a capture
   register clocked with the unit as they leave its pipeline.
3. When the capture is seen on clk_i, through a synchronizer, the lane drops
   the test select. When the selector reports clk_test_i off, the lane waits
   two more cycles, so that clk_i runs the units again, and until the units
   are empty.
4. On clk_i the lane compares the captured result with E0 (and E1 when
   HAS_E1 is set) and the captured saturation flag with SAT, and answers
   PASS if all are equal and FAIL otherwise.

If work becomes pending before the capture has been seen on clk_i, the
test yields. The lane drops the test select as soon as the selector has
reported clk_test_i on (at once if it already has), returns the units to
clk_i as in step 3 and waits until they are empty. It then raises its
readies again without an answer and stays armed, so the same pattern starts
again in the next idle period and the answer follows that test. An
operation that arrives during a test therefore waits at most the test
length, and usually only for the return to clk_i. A yield never drops the
select before the selector has reported clk_test_i on, because a shorter
select would not pass the selector's own handshake.

Cycles are counted on clk_i, with the cycle in which the test starts as
cycle 0. If the selector has not reported clk_test_i on within 32 cycles of
the start (NK_LN_CLOCK_WAIT), the lane drops the test select at the end of
cycle 33 and answers FAIL. A unit that took the pattern in that last moment
finishes it on clk_i, and the lane waits until the units are empty and
compares its result as usual.

The capture limit is 32 cycles of clk_i from the start (NK_LN_CAPTURE_WAIT).
If the selector has reported clk_test_i on and the capture has not been seen
on clk_i within that limit, the lane drops the test select at the end of
cycle 33, returns the units to clk_i as in step 3 and answers FAIL, whatever
the unit pushes later. Back on clk_i, a test that has been neither captured
nor yielded answers FAIL as soon as the units are empty, because no push is
left to come. A test whose result push never comes, or comes too late, is
therefore answered FAIL.

The answer, or the return to the armed state after a yield, must come at
most 64 cycles of clk_i after the start. The select is dropped at the end of
cycle 33 at the latest, whether on a capture seen in cycle 33, on the
capture limit, on the clock wait or on a yield. The selector's test side
turns off within three edges of clk_test_i, which is never slower than clk_i
(by the end of cycle 36), the lane sees it off through its two-flop
synchronizer by cycle 39 at the latest, waits two more cycles (40 and 41)
and from cycle 42 waits until the units are empty. A unit that took the
pattern by cycle 6, as on a selector that works, has had at least 27 edges
for a latency of at most six, so the units are empty in cycle 42 and the
answer comes 42 cycles after the start at the latest. A unit that takes the
pattern in the last moment of the clock wait takes it by cycle 35 and is
back on clk_i from cycle 39, so it is empty, and the test answered, within
44 cycles.

The unit's micro-operation is formed from the control word and the
position word as listed in the following table. It is the micro-operation
that nk_vseq would issue for one word of an instruction, and always the
first word of it.

=========================  =====================================================================
Field                      Value
=========================  =====================================================================
Operation                  OP, SEW and VXRM of the control word, to the unit named by UNIT
Operands                   vs2 = A, vs1 or the scalar = B, old vd = C, the odd accumulator word
                           of a widening multiply-accumulate = D
v0                         MASK, element i of the word in bit i
vm, element enables, body  VM, EN, LO and HI of the position word (0, 0xFF, 0 and 64 without one)
Mask index                 MIDX of the position word (0 without one)
Logical lane               LANE of the position word (0 without one)
Part                       PART of the control word
First and last             First set; last set except for a reduction
=========================  =====================================================================

A narrowing operation places its narrow elements in the upper half of the
result word whatever its part, and the lower half is that of C. An element
that is not enabled keeps the upper half of C in its place. A real
narrowing instruction keeps its first half in the ALU between its two
words, and a test leaves that half untouched, as it leaves the mask word of
a compare that is being assembled. Because a test word is always the first
of its instruction, neither is read.

A reduction pattern runs as two words of one reduction instruction with the
same operands and fields, the first with FIRST set, which seeds the
partial result, and the second with FIRST clear, which reads it. Neither is
the last word, so no partial result is offered to the cross-lane network,
and the partial result register holds nothing live during a test, because
a test starts only while no vector instruction is in flight. The lane
captures the second push. Per element slot at the reduction's accumulator
width (twice SEW for vwredsum and vwredsumu), with x the slot's operand from
A (its PART half for a widening reduction, sign-extended for vwredsum), or
the operation's identity where EN is clear, and p the slot's partial result
after the first word, the captured word holds:

- x + p for vredsum, vwredsumu and vwredsum,
- x - p for vredminu, vredmin, vredmaxu and vredmax,
- x - p - 1 for vredand, vredor and vredxor,

where slots with EN clear keep C. The partial result after the first word is
the reduction of the seed and x, and the seed is element 0 of B in slot 0 of
logical lane 0 and the identity elsewhere.

A pattern whose OP is a divide or remainder (NK_ALU_DIVU to NK_ALU_REM) or a
code that nk_lane.vh does not define for its unit is not run. The lane
answers FAIL on its ARM at once, because a divide can run longer than a test
may. The image check of Section 13.3 refuses such patterns, so they reach a
lane only from a test bus that nk_lhm does not drive.

A test never writes the VRF, never raises a done signal, never sets vxsat
and never changes any other state that software can see. The test register
takes WORD commands only while no ARM is outstanding.

13.9 Fence, spare and lane maps
-------------------------------

Every tile has a lane map, which gives the physical slot (0 to 4) of each of
the four logical lanes, and three slot sets, which nk_lhm keeps and drives
to the tile through map requests. The slot that no logical lane uses is the
tile's spare. LANE_CFG[t] holds them, as listed in the following table.

=======  ==========  ===================================================================
Bits     Field       Description
=======  ==========  ===================================================================
11:0     MAP         Logical lane l in bits 3l+2:3l; the identity (0x688) after reset
20:16    FENCED      Slots fenced after a confirmed fail; never mapped
25:21    UNUSABLE    Spares whose own test failed; never mapped
30:26    WORN        Mapped slots with a confirmed fail and no usable spare
=======  ==========  ===================================================================

A slot in any of the three sets leaves the schedule. The decision on a
confirmed fail of slot s in tile t depends on the slot's state, as listed in
the following table.

==================================  ================================================================
State of slot s                     Outcome
==================================  ================================================================
Mapped, spare f not in a set        Map request with copy from s to f and the map with s replaced
                                    by f. s joins FENCED when the request is sent. FENCED pulses on
                                    irq_set_o when the tile acknowledges
Mapped, spare f in a set            s joins WORN and stays in service. EXHAUSTED pulses at once
Not mapped (the spare)              s joins UNUSABLE without a map request. SPARE_BAD pulses at once
Already in a set                    No change
==================================  ================================================================

The handshake with the tile is four-phase. nk_lhm sets map_copy_o,
map_from_o, map_to_o and map_o, raises map_req_o[t], and keeps them stable
until map_ack_i[t] is high. The tile performs the change and then raises
map_ack_i[t]. nk_lhm drops map_req_o[t], and the tile drops map_ack_i[t].
nk_lhm starts a new request only after the acknowledge has dropped, and has
one request outstanding at a time.

In the tile the request is served by nk_xlane_spare, which holds the lane
map of nk_lane_array and runs these steps:

1. The request and its fields are registered. nk_xlane_spare raises
   fence_req to nk_vseq and waits for fence_ack.
2. With map_copy_o set, it waits until every bit of lane_idle_o is high and
   presents the copy of slot map_from_o into slot map_to_o on the copy port
   of nk_lane_array (Section 10.6), then waits for copy_done_o.
3. It waits until every bit of lane_idle_o is high and loads map_o into the
   lane map.
4. Once every bit of lane_idle_o is high again, it drops fence_req and
   raises map_ack_i[t] in the same cycle. It drops map_ack_i[t] in the
   cycle after it sees map_req_o[t] low.

The stop and drain handshake with nk_vseq is listed in the following table.

===========  ====  =======================================================================
Signal       Dir   Meaning
===========  ====  =======================================================================
fence_req    in    While high, nk_vseq accepts no vector instruction from the core
                   (vd_ready_o and ck_valid_o stay low). Instructions it has accepted
                   run to completion
fence_ack    out   One-cycle pulse, repeated every second cycle, while fence_req is high,
                   the instruction queue is empty, nothing is in issue, no scalar result
                   waits for the core and every bit of lane_idle_o is high
===========  ====  =======================================================================

From the first fence_ack until fence_req drops, nk_vseq and nk_vlsu offer
nothing on the ALU, MAC, cross-lane and VRF ports of nk_lane_array, because
every instruction that could use them has completed. A bound checker
(nk_tile_fence_chk) asserts this in every tile. A lane test may start and
end while the tile is fenced, since it uses only the lane's own ALU and MAC,
and the steps above wait for it through lane_idle_o. A fence therefore takes
the drain of the vector instructions in flight, the copy (64 words), and a
few cycles for each handshake. make test-lane measures the whole request,
from map_req_o[t] to map_ack_i[t], with micro-operations in flight when the
request arrives.

Software sees the same results and no trap across a fence, because every
instruction completes on the old map and every later one runs on the new map
with the same VRF contents. A reset during a fence returns the lane map to
the identity, as every reset does.

A write of LANE_CFG[t] is refused when MAP does not name four different
slots of 0 to 4, or names a slot of FENCED or UNUSABLE. An accepted write
replaces the three sets at once. If MAP changes, nk_lhm sends a map request
without a copy and answers the write after the acknowledge, so software can
restore a known worn lane's map and sets after reset. A map change without a
copy changes the contents that software sees in the logical lanes it moves,
so software writes a new map only while no vector state is live, for example
at boot. Map requests from fences and from writes are served one at a time
in the order they arrive, a fence first when both wait. Reads of LANE_CFG
are answered at once, also while a request is with a tile.

13.10 History
-------------

Every PASS and FAIL answer of a visit is logged in the history table, a
256 x 128 single-port RAM used as a FIFO. An entry is 16 bytes, laid out in
memory as listed in the following table (word 0 at the lower address).

=====  =======  =========================================================================
Word   Bits     Field
=====  =======  =========================================================================
0      63:0     Time stamp: mtime_i in the cycle in which the answer was on tst_done_i
1      3:0      Tile
1      6:4      Slot
1      7        1 FAIL, 0 PASS
1      15:8     Pattern index
1      19:16    Clock step of the test
1      20       Retest at step 0
1      21       Untested report: the lane answered ABORTED, bits 7 and 20 are zero
                and bits 15:8 hold the pattern that was withdrawn
1      31:24    Temperature code of the visit
1      47:32    Passes dropped since the previous entry, saturating at 0xFFFF
1      63:48    Zero
=====  =======  =========================================================================

A fail entry and an untested report are never dropped. A pass is logged
only while more than two entries are free, and is otherwise counted in
HIST_DROP and in the next entry's dropped count. A visit starts only while
two entries are free, and a visit logs at most two fails or one report, so
they always find room.

While DRAIN_EN is set, HIST_SIZE is at least 2 and hold_i is low, nk_lhm
writes the oldest unsent entry to ring entry P at HIST_BASE + 16 P, where P
starts at HIST_WRPTR, as long as the ring is not full, that is the entry
after P is not HIST_RDPTR. The entry after P is P + 1, or 0 when P + 1
equals HIST_SIZE. Up to four writes are outstanding, with tags 0 to 3. Each
is a two-flit WRITE request of 16 bytes (Section 7.3) with the safety
partition in its header, on the safety partition's VC level, sent to the
home of its address: the tile of a tile memory address, or the nk_axi port
of row 1 for a DRAM address. The home checks it against the safety
partition's windows like any other request. An entry leaves the table, and
HIST_WRPTR advances past it, when its ACK with status OK has arrived and so
have the ACKs of every older entry. HIST fires on irq_set_o for every entry
that leaves. Software reads entries from HIST_RDPTR up to HIST_WRPTR and then
moves HIST_RDPTR. To place or move the ring, software clears DRAIN_EN, waits
until HIST_STATUS shows no write outstanding, sets HIST_BASE and HIST_SIZE,
writes HIST_WRPTR and HIST_RDPTR to the same entry (usually zero) and sets
DRAIN_EN again.

Each request is charged three flits against the safety partition's mesh
bucket (MESH_RATE and MESH_BURST of Section 4.3), with the rules of Section
9.10, before its head flit is sent. An ACK with status ACCESS or BUS sets
ERR in HIST_STATUS and stops the drain. The same happens, without a request,
for an entry address outside tile memory and DRAM. Once the outstanding
writes have answered, the unsent position returns to the oldest entry, so
nothing is lost. The drain resumes when software clears ERR. Request flits
are never addressed to nk_lhm. One that arrives is dropped and its credit is
returned.

While hold_i is high nk_lhm starts no request, finishes the one it is
sending, and raises held_o once no write is outstanding.

13.11 Reset
-----------

While rst_ni is low nk_lhm accepts no register access, flit, answer or
acknowledge, and its outputs follow Section 13.1. After the release every
register has its reset value, the history table is empty, every lane map is
the identity with empty slot sets, no test is armed, no retest is pending,
the image check has neither passed nor failed, clk_test_i is taken to be at
step 0, and the records are rewritten as Section 13.4 describes.
Register accesses other than LANE_INFO are answered during that rewrite,
from the first cycle after the release. The repository and the history RAM
keep their contents, which are not used until PAT_COUNT is written and new
entries are logged.

The clock controller, the temperature sensor, the mesh and every tile are
reset with nk_lhm. A test in flight when rst_ni falls is lost, and the
lane's clock selector returns to clk_i with the lane's reset. An ACK whose
tag has no write outstanding is dropped.

13.12 Pattern image
-------------------

The repository image for this design is sw/include/nk_lhm_patterns.h, a
generated constant table of NK_LHM_PAT_WORDS words holding NK_LHM_PAT_COUNT
patterns in the format of Section 13.3. Boot software loads it as Section
13.3 describes. make lhm-patterns regenerates it with
dv/unit/lhm/lhm_patterns.py, and make lhm-coverage measures its stuck-at
coverage with kyupy. The generator writes INDEX and COUNT into every
control word of an image it writes. Its stamp mode rewrites them in an
existing image, and its subset mode writes the first patterns of an image
as an image of their own, which the cluster tests use as a second pattern
set.

The circuit under test is the datapath of one lane's nk_lane_alu and
nk_lane_mac: the logic that reaches the result word, the saturation flag or
the push that captures them, synthesized by Yosys into two-input gates and
multiplexers. The divider is left out, because a divide pattern is never
run (Section 13.8). A flip-flop behind a clock gate is simulated as a
flip-flop with the gate's enable. A pattern is applied as the lane applies
it: the unit starts from its reset state, the fields of Section 13.8 are
driven and held, a reduction fires its second word in the next cycle with
FIRST clear, and the MAC takes its passes from its own busy output. A fault
counts as detected only where the lane would answer FAIL: when the push that
the lane captures (the second of a reduction, the first otherwise) has
another result or flag (the upper word only for a widening multiply), or
when that push does not come within the capture limit of Section 13.8. The
limit is counted in edges of the unit's clock at a test clock of twice the
frequency of clk_i, the fastest that the measurement allows for, which gives
the most edges: the unit takes the pattern two cycles of clk_i and two edges
of clk_test_i after the start at the earliest, and a capture made by the end
of cycle 31 can still be seen on clk_i in cycle 33, so the push must come
within 56 edges after the edge that takes the pattern. A push that comes
later than the fault-free one but within that limit, with the fault-free
result and flag, is not detected, although at step 0 the lane may answer
FAIL for it. Expected values
come from the lane reference model of dv/unit/lane, and the fault-free
netlist must agree with it on every candidate.

The generator draws random candidates of the combinations of Section 13.3
that the lane runs, at every rounding mode and mask, with corner elements in
the operands. Half of the ALU candidates are drawn from the operations whose
logic random candidates reach least often: the rounding shifts, narrowing
clips and averaging adds, vid, the compares, the reductions, the extensions
and the widening adds. Six in ten carry a position word with a random lane,
mask index, body and vm, and seven in ten are seeded, storing each operand
only with a chance of 0.15. It fault-simulates four batches of 256 per unit
on a random sample of 1,200 fault sites (2,400 faults) per unit.

Focused rounds follow for the sampled faults that no candidate detects (8
rounds unless --focus-rounds gives another number). A candidate carries a
fault when the fault changes a flip-flop input or an output in some cycle
of its test, because its operation then reaches the fault's logic. Each
round draws 256 candidates near the carriers, taking the missed faults in
turn: the carrier's operation, element width and part with fresh fields, a
new seed, another rounding mode, or one operand with a few bits flipped or
replaced. The round is fault-simulated on the faults still missed, and its
own carriers join the seeds of the next round.

Unless --no-proofs is given, every sampled fault that is still missed and
that some candidate carries is then handed to yices-sat on the unit unrolled
over the lane test from its reset state. The operation, element width and
part are fixed to those of a carrier, so constant propagation cuts the
unrolled netlist down to the logic that the operation reaches, and the other
fields of the control and position words are free under the rules of Section
13.3. Each call is cut at --target-timeout seconds (20 by default), and the
search of a unit at --target-budget seconds (600), so a hard fault costs a
bounded time and is left without a pattern. A pattern that the solver finds
is checked in kyupy and against the model, its operands that the fault does
not need are set to zero, and it joins the candidates.

The generator then fills the 512 words, first with the best candidate at the
last v0 window of a register and the best at the second word of a mask
logical operation, and then greedily with the candidate that detects the
most faults not yet detected per word, each sampled fault weighted by the
number of its unit's faults it stands for. Patterns whose faults the others
also detect are dropped and the words refilled, and words left over go to
candidates that detect faults found only once.

make lhm-coverage simulates the image on another random sample of 1,000
fault sites per unit and combines the units by their fault counts, with a
95% confidence interval. Unless --no-proofs is given, it also judges every
missed fault of its sample with the solver and gives the test coverage, the
detected share of the faults not proven untestable, beside the stuck-at
coverage. An undecided fault stays among the faults of the test coverage,
and make lhm-coverage fails while one is left. The committed image was
generated with --no-proofs and before the generator had focused rounds, so
it holds neither focused nor targeted patterns. An image generated with them
reached no higher coverage (below), so the results, listed in the following
table, are those of the committed image. The stuck-at rows are those of make
lhm-coverage LHM_PAT_ARGS=--no-proofs, which gives the same stuck-at figures
without judging the missed faults. The test coverage was measured on the
first 100 sites of the coverage sample per unit, the only part of it that
was judged (make lhm-coverage LHM_PAT_ARGS="--sample 100 --proof-timeout
40").

=================================  ============  ============  =========================
Figure                             ALU           MAC           Lane datapath
=================================  ============  ============  =========================
Patterns in the image              131           39            170 (512 words)
Stuck-at faults                    86,158        78,700        164,858
Sampled faults detected            1,585/2,000   1,852/2,000
Stuck-at coverage                  79.3%         92.6%         85.6% (+/- 1.1%)
Target                                                         95%
Judged sample (100 sites)          200           200           400 faults
Proven untestable                  17            15            32
Undecided                          0             1             1
Test coverage                      83.6%         97.3%         90.2% (+/- 3.0%)
=================================  ============  ============  =========================

The stuck-at coverage target is missed, and the test coverage is a different
figure that does not replace it. On the generator's own sample the image
detects 81.0% of the ALU's faults and 95.0% of the MAC's, and some candidate
83.3% and 95.1%. In the coverage sample 2 detected faults (1 of the ALU and 1
of the MAC) are detected only because the captured push does not come within
the capture limit, with no compare failing, and the lane answers FAIL for
them on that limit. make lhm-undetected lists the undetected faults of the
coverage sample by kind and by the RTL signal they lie on, or by the first
register or named signal they reach, with their verdicts when the solver is
run.

An image generated with focused rounds and the targeted search (make lhm-
patterns LHM_PAT_ARGS="--sample 600 --focus-rounds 8 --target-budget 300",
24 minutes on two cores) holds 167 patterns in 511 words. The focused rounds
raised the ALU faults of the generator's sample that some candidate detects
from 1,002 to 1,059 of 1,200 and left the MAC at 1,150, and the image
detects 1,026 and 1,150 of them. On the coverage sample it detects 1,598 of
the ALU's 2,000 faults (79.9%) and 1,825 of the MAC's (91.3%), so 85.3% +/-
1.1% of the lane datapath, which is no higher than the committed image. A
focused pattern is drawn to detect one sampled fault, and few faults outside
the sample share its path, so the gain does not carry over, and the MAC lost
six patterns to it in the selection. The targeted search found no pattern
within its budget: of the ALU's 141 sampled faults still missed, 83 are
carried by no candidate and were not aimed at, and none of the other 58 gave
a pattern with the operation of one of its carriers. The MAC's 50 split into
21 not aimed at and 29 without a pattern.

A fault on the hold multiplexer of a clock-gated flip-flop (its fed-back
output, or the gate's enable stuck at one) changes a register only after its
value has been used, wherever a stage is read in the cycle after it is
loaded, because the operands are held still for the whole test. The
narrowing half and the compare mask word are not loaded during a test
(Section 13.8), so that logic is not tested either. Logic that only a
combination refused by the table of Section 13.3 reaches is not tested, and
the MAC keeps no high half of a 64-bit product (Section 10.6), because vmulh
and vsmul at SEW 64 are refused. On the judged sites the solver proved every
missed fault on a hold multiplexer untestable (13 of the ALU's and 10 of the
MAC's), and one ALU fault is untestable only because of the position rules
of Section 13.3. In the whole coverage sample the hold multiplexers hold 92
of the ALU's 2,000 sampled faults (4.6%) and 72 of the MAC's (3.6%). Most of
the 34 missed faults that the solver found testable lie on the ALU's
rounding increment and its operand preparation in E1. A proof of
untestability holds for a unit that starts from its reset state, as the
measurement assumes. Every such fault is counted as undetected in the
stuck-at coverage.

The missed faults of the first 150 sites per unit of the coverage sample
(make lhm-undetected LHM_PAT_ARGS="--no-proofs --sample 150") are grouped
in the following table.

=====================================================  =====  =====
Group of missed faults                                 ALU    MAC
=====================================================  =====  =====
Sampled faults                                         300    300
Missed                                                 68     23
On a hold multiplexer (feedback, enable or data)       18     11
Shifter rounding increment (input of e2_rnd_q)         12
E1 operand preparation (cone of x_e1 and y_e1)         11
Shift and logic word, reduction step, E3 selection     13
Narrowing half and compare mask word cones             7
Other ALU logic                                        7
Rounded and saturated result (cone of result_r)               7
Multiplier products, sign and accumulator add                 5
=====================================================  =====  =====

Three of the ALU's missed faults on hold inputs are untestable by structure
(below), and the structural check finds no other missed fault of the listing.

make lhm-untestable counts, over every fault of the two netlists, the faults
that no lane test can detect because of the structure alone. A three-valued
simulation of the test from the reset state, with every pattern field and
operand unknown and only what the test fixes held constant (test_i,
red_ready_i, FIRST, the fire or start cycles and the zero destination),
finds the lines that keep one value in every cycle, and such a line stuck
at that value is untestable. A line is unobservable when every path from it
to the result word, the flag and the push meets a gate input whose other
input is held at its controlling value, or a multiplexer input that a
constant select never chooses, and both of its faults are then untestable.
The faults on the fed-back input of a hold multiplexer are counted apart,
because their untestability follows from the timing of the test, which the
check does not see. The counts are listed in the following table.

=================================  ===============  ===============  ===============
Figure                             ALU              MAC              Lane datapath
=================================  ===============  ===============  ===============
Stuck-at faults                    86,158           78,700           164,858
Constant line                      773              0                773
Unobservable line                  390              0                390
Untestable by structure            1,163 (1.35%)    0                1,163 (0.71%)
On hold multiplexer feedback       1,852 (2.15%)    1,542 (1.96%)    3,394 (2.06%)
=================================  ===============  ===============  ===============

Of the ALU's faults that are untestable by structure, 860 lie on the compare
mask word and the narrowing half or in the logic that feeds only them
(mask_word_q and mask_new, hold_data_q, narrow_half and hold_mask_q), which
only a word after the first of an instruction reads and which a test leaves
alone (Section 13.8). As a check of the analysis, make lhm-untestable fault-
simulates the image on every fault that it calls untestable and fails if one
is detected, and the committed image detects none of the 1,163. The check
gives a lower bound, because it sees neither the rules of Section 13.3 nor
the correlation between the unknown fields. The solver's proofs on the
judged sites give the fuller figure: 32 of the 400 judged faults, 8.0% +/-
2.7% of the lane datapath when the units are combined by their fault counts,
are untestable. The stuck-at coverage that any image in the format of
Section 13.3 can reach under the test of Section 13.8 is therefore about
92%, and it lies below the 95% target at 95% confidence.

14 Where requests meet
======================

The outcome wherever two requests meet on one address or resource is listed
in the following table.

==================================  ==============================================================================
Case                                Outcome
==================================  ==============================================================================
Two requests to one bank, one       The bank arbiter grants one per cycle. Between partitions the share follows
cycle                               WEIGHT (deficit round robin in bank cycles); within the tile's own partition
                                    the order among core, refill and nk_vlsu is free. Each bank serves one access
                                    per cycle.
A request to a word with a          Not granted until the read-modify-write (narrow write, partial vector word,
read-modify-write in flight         AMO, SC) has written back, so it sees the merged word and is never overwritten
                                    by the older merge.
One hart's requests to one bank     Performed in issue order: local ones through the tile port in order, remote
                                    ones through one NI in order on one VC level.
One hart's requests to different    Order is free; FENCE waits until every load has returned and every store has
banks or nodes                      been acknowledged.
LR/SC from harts of two             Each hart has one reservation per bank, for the 8-byte word of its LR. Any
partitions on one word              write to the word, SC and AMO included and from any hart, clears every
                                    reservation of that word. An SC succeeds only while its hart's reservation of
                                    the word is valid, so at most one of two racing SCs succeeds, the one performed
                                    first. The core fails an SC locally, without a request, when its address
                                    differs from the last LR's or a trap or xRET came between them.
Two requests to one 64-byte block   The later one waits until the earlier burst completes (Section 12). Requests
at nk_axi                           of different harts to one block are ordered only by their arrival at nk_axi,
                                    which is free.
Scalar and vector accesses of one   The rules of Section 10.4.
hart
Partition commit against traffic    Requests of involved partitions are drained before the copy and held until
                                    after the instruction caches are invalidated (Section 11.4). Requests of other
                                    partitions are not affected.
Two responses for one requester in  The local response goes first and the remote one waits (Section 8.2).
one cycle
Two harts writing hart-visible      Performed in the order they reach nk_part; arrivals at one barrier in the
registers                           same cycle are all counted.
Configuration write during a        Shadow writes are allowed; they take effect at the next commit. A COMMIT
commit                              write is ignored.
Lane map request against vector     Instructions accepted before fence_req rises complete on the old map; the core
instructions of the tile            waits at dispatch for the rest, which run on the new map (Section 13.9).
Lane test against a fence in one    The test runs; the copy and the map switch wait until every lane is idle.
tile                                A test armed on a slot that a map switch moves runs on that physical slot.
Fence and LANE_CFG write for one    One map request at a time, the fence first when both wait (Section 13.9).
tile
==================================  ==============================================================================

15 Errors
=========

The error cases and their outcomes are listed in the following table.

=======================================  ===================  =============================================================
Error                                    Detected at          Outcome
=======================================  ===================  =============================================================
Window, PMP or hole, core data access    Core (PMP), tile     Precise load or store/AMO access fault, mtval = address,
                                         port                 memory unchanged
Window, PMP or hole, instruction fetch   Core, tile port      Precise instruction access fault
Same, vector access                      nk_vlsu              Precise fault with vstart at the first faulting element
Misaligned scalar access                 Core EX              Precise address-misaligned exception
Illegal instruction or vtype             Core, nk_vseq        Precise illegal-instruction exception, mtval = instruction
Window violation at a home               Home NI, nk_axi      No memory change, status ACCESS, WINDOW error logged
AXI SLVERR or DECERR                     nk_axi               Status BUS, BUS error logged
Error response to a load, LR, SC, AMO    Core                 rd is written with zero; no trap
Error response to a store                Core                 Counted as acknowledged; no trap
Error response to a refill               Core                 Instruction access fault when the instruction is reached
Error response to a vector access        nk_vlsu              Loaded elements are written with zero; no trap
Disallowed hart-visible access           nk_part              Reads zero, no effect, HART_REG error logged, status OK
Unmapped configuration offset            nk_part              SLVERR, reads zero
=======================================  ===================  =============================================================

Every logged error sets ERR in IRQ_STATUS until the log is emptied.

16 Reset
========

rst_ni resets every unit. It acts asynchronously, so a low pulse of any length
resets the cluster, with or without clk_i edges while it is low. While it is
low, and until the synchronized release two rising edges of clk_i later,
s_axil_awready_o, s_axil_wready_o and s_axil_arready_o are low, every m_axi
valid output is low, clk_step_req_o, temp_req_o and irq_o are low, and no unit
accepts a transfer from another. RAM contents are kept, and every control
state and valid bit is cleared. The partition tables return to their reset
values, the error log is emptied, the lane maps return to the identity and
every hart is idle until FETCH_EN is written. A transaction outstanding on the
AXI4 port when rst_ni is asserted is abandoned, so the AXI slave must be reset
with the cluster. A transfer may be presented on any port in the first cycle
after the release and is accepted normally.

17 Testbench interface
======================

17.1 Retire trace
-----------------

nk_core has trace outputs that nk_tile leaves unconnected and the testbench
observes through a bound monitor. They are listed in the following table.

===================  =====  ===========================================================
Signal               Width  Description
===================  =====  ===========================================================
trc_valid_o          1      An instruction leaves WB this cycle, retired or trapped
trc_pc_o             64     Its PC
trc_insn_o           32     Its encoding
trc_trap_o           1      It took an exception, or an interrupt was taken before it
trc_intr_o           1      The trap is an interrupt
trc_cause_o          64     mcause written by the trap
trc_tval_o           64     mtval written by the trap
trc_rd_we_o          1      rd is written now with trc_rd_data_o
trc_rd_o             5      Destination register
trc_rd_data_o        64     Value written
trc_rd_late_o        1      rd will be written later (load, LR, SC, AMO, vector scalar result)
trc_mem_addr_o       40     Address of a scalar memory instruction
trc_late_valid_o     1      A late write of rd happens this cycle
trc_late_rd_o        5      Its register
trc_late_data_o      64     Its value
===================  =====  ===========================================================

An interrupt is reported on the first instruction that it pre-empts, with
trc_trap_o and trc_intr_o high. An SC that fails in the core
(Section 8.2) writes 1 to rd at WB.

17.2 Bank trace
---------------

nk_smem has trace outputs that report every access its banks perform, in the
cycle the data is read (two cycles after the grant), one per bank per cycle.
They are listed in the following table, with bank b in the slice b of each
flat vector.

=======================  ======  ======================================================
Signal                   Width   Description
=======================  ======  ======================================================
trc_bank_valid_o         8       Bank b performed an access
trc_bank_op_o            8x4     Operation
trc_bank_row_o           8x11    Row
trc_bank_hart_o          8x4     Requesting hart (0 when trc_bank_is_hart_o is low)
trc_bank_is_hart_o       8       The requester is a hart
trc_bank_rdata_o         8x64    The word before the access (zero for a whole-word write)
trc_bank_wmask_o         8x8     Bytes written (zero for a read or a failed SC)
trc_bank_wdata_o         8x64    The word after the access
trc_bank_src_o           8x2     Requester: 0 core, 1 refill, 2 nk_vlsu, 3 remote
=======================  ======  ======================================================

17.3 Program end
----------------

A test program ends by storing to the 8-byte word at its ELF symbol tohost,
which lies in DRAM. The value 1 means pass, and any other odd value (code
shifted left by one, plus one) a failure with that code. The DRAM model of the
testbench watches for the store.

17.4 Hooks
----------

nk_cluster instantiates the tiles in one generate loop, g_tile[t].u_tile, and
each tile holds u_core (nk_core), u_smem (nk_smem), u_ni, u_rtr, u_vseq,
u_vlsu, u_lanes and u_spare (nk_xlane_spare). nk_lhm is u_lhm and nk_part
is u_part. A bound monitor identifies its hart by the hart_id_i port
of nk_core and its tile by the tile_id_i port of nk_smem or nk_vlsu. Every unit has the
ports clk_i and rst_ni. The testbench reads and writes tile memory only
through the tasks nk_tb_backdoor_smem_read and nk_tb_backdoor_smem_write of
dv/tb/nk_tb_backdoor.sv, which is included inside the testbench module and
reaches the bank RAMs of u_dut by hierarchical names.

The lanes of a tile are u_lanes.g_lane[s].u_lane (nk_lane) for slot s. A
monitor bound into nk_lane reads its tile from the tile_id_i port and its
slot from the slot_i port, which drive no logic, and the lane's test clock
from clk_test_i. The capture of a lane test and its window are held in the
lane's u_test (nk_lane_test), as listed in the following table.

=======================  ======  =====  ===========================================================
Signal                   Clock   Width  Description
=======================  ======  =====  ===========================================================
u_test.tst_cap_q         unit    129    Captured result: bits 63:0 the result word, bits 127:64 the
                                        upper word of a widening multiply (zero otherwise), bit 128
                                        the saturation flag
u_test.tst_cap_seen_q    clk_i   1      High from the cycle after the capture has been seen on clk_i
                                        up to and including the cycle in which the answer is formed,
                                        only for a test that will be compared
=======================  ======  =====  ===========================================================

While tst_cap_seen_q is high, tst_cap_q is stable and feeds only the
compare of Section 13.8, so a value forced on it then changes that answer
and nothing else. The force must be released after tst_done_o of the lane
has pulsed. The next test loads tst_cap_q again before it is compared.

18 Implementation choices
=========================

The choices that the RISC-V specifications leave to an implementation are
listed in the following table.

==========================  ==============================================================================
Item                        Choice
==========================  ==============================================================================
misa                        0x8000000000101101 (RV64, A, I, M, U); V is clear because the vector unit
                            implements Zve64x only
mstatus                     MIE, MPIE, MPP (WARL over M and U, a write of 1 or 2 sets U), MPRV, TW and
                            VS are implemented; UXL reads 2, SXL and FS read 0, SD is set
                            while VS is Dirty; VS is Off after reset
VS field                    Becomes Dirty on every accepted vector instruction and every vector CSR write
mie, mip                    Bits 3, 7, 11 and 16 exist. MSIP, MTIP and MEIP in mip are read-only; bit 16
                            is set by the barrier event and set or cleared by CSR writes
Interrupt priority          MEI, MSI, MTI, then local interrupt 16
WFI                         Resumes when mip AND mie is not zero, whatever mstatus.MIE says; in U mode
                            with mstatus.TW set it raises an illegal-instruction exception
mtval                       Breakpoint: PC of the ebreak. ecall: zero. Misaligned jump: the target.
                            Instruction access fault: the PC of the instruction. Illegal instruction:
                            the instruction. Load and store faults: the address
PMP                         Eight entries in pmpcfg0, pmpaddr holding address bits 39:2, an 8-byte grain
                            (G = 1): a write of A = NA4 stores NAPOT, TOR compares address bits 39:3, and
                            bit 0 of pmpaddr reads zero while A is OFF or TOR. W is cleared when R is
                            clear. pmpcfg2 to pmpcfg14 and pmpaddr8 to pmpaddr63 read zero. An AMO needs
                            R and W, LR needs R and SC needs W
Counters                    mcycle and minstret, also read as cycle and instret, which are read-only.
                            M mode always reads cycle and instret, and U mode reads each while its
                            mcounteren bit (bit 0 for cycle, bit 2 for instret) is set. The other
                            mcounteren bits read zero. time (0xC01) is illegal (mtime is memory
                            mapped), and mcountinhibit reads zero and ignores writes. mhpmcounter3 to
                            mhpmcounter31 and mhpmevent3 to mhpmevent31 read zero and ignore writes, and
                            hpmcounter3 to hpmcounter31 are illegal
menvcfg                     Reads zero and ignores writes
mepc                        Bits 1:0 read zero
LMUL                        1 to 8; a fractional LMUL sets vill
vsetvli                     vl = min(AVL, VLMAX)
Agnostic elements           Tail-agnostic and mask-agnostic elements are left undisturbed
SEW 64 in Zve64x            vmulh, vmulhu, vmulhsu and vsmul at SEW 64 are illegal
Outside the subset          vrgather, vrgatherei16, vcompress, segment accesses and floating point are illegal
Whole-register operations   Run while vill is set
==========================  ==============================================================================

19 Protocol models
==================

The mesh protocol and the home bank pipeline are model-checked with rumur
(make model, outside CI). The models are model/nk_mesh_protocol.m and
model/nk_bank_pipe.m.

19.1 Mesh protocol model
------------------------

model/nk_mesh_protocol.m is a Murphi model of the request and response
protocol, run by make model. Two harts in partitions 0 and 1 send requests
through their own NIs and one router to a single home bank with one word.
Requests and responses use separate virtual networks with per-VC credits, and
every flit moves on its own. The model has the response reservation at the
requester, issue-order injection, wormhole VCs, per-partition home queues with
the response-space rule, the bank pipeline between grant and response, posted
stores with acknowledgments, FENCE, AMOs and LR/SC with one reservation per
hart at the home. Both start states are explored: each partition on its own
VC level, and both partitions on level 0.

The model checks that no request is lost or duplicated, that the requests of
one hart are performed at the home in issue order, that an SC succeeds exactly
when no write to the word came between its hart's LR and the SC, that a FENCE
completes only after every older access of its hart has been acknowledged,
that credits and reserved response space are conserved, and that every flit
arrives where a state expects it. A message that a state does not expect is
an error. When both programs have finished and the network is empty, the model
checks the final state and starts over, so a state without an enabled rule is
a deadlock. Every other rule advances a program or moves a message one step
toward its end, so the deadlock check also excludes livelock.

The model is cut to its smallest useful size so that it runs within five
minutes. It leaves out the following:

* more than two accesses per hart between quiescent points,
* VC buffers deeper than one flit, packets longer than two flits, more than
  two tracker entries and a response buffer larger than three flits,
* more than one home bank and more than one word,
* a tile that is both a requester and a home (the link sharing of Section
  9.8 is argued, not modelled),
* regulator timing, allocator priorities and the weighted arbiters, which the
  model replaces by every possible order,
* ACCESS and BUS responses, partition commits and resets.

The decisions taken while writing the model are the following, and the RTL
follows each of them:

* A tracker entry and its response space are released only when the response
  has been handed to the tile port.
* The home grants a partition's request only while its response queue has
  room counting the grants still in the bank pipeline.
* Every packet of a partition uses the partition's VC level, and a response
  returns on the level of its request.
* A VC carries one packet from head to tail, at the home's response injection
  as on router links.
* A store counts as complete for FENCE only when its ACK has reached the
  tile port.
* An SC, successful or not, clears its own hart's reservation. A successful
  SC, an AMO and every write clear every reservation of the word.

19.2 Mesh protocol model results
--------------------------------

The committed model explores 2,155,674 states and reports no error (make
model). Each rule above was also removed in a
scratch copy of the model, and each copy produced a counterexample, which is
listed in the following table with the test that covers it. These copies are
deliberate test faults and are not part of the project.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Rule removed
     - Counterexample
     - Test
   * - VC level fixed per partition (VC chosen per request instead)
     - Hart 1 issues a 64-byte read and then an 8-byte store to the same
       bank. The read's packet waits on one VC while the store passes it on
       the other, and the store is performed first.
     - Top level: a hart issues a 64-byte read, then a store to the same
       bank, with the first VC of the path stalled by other traffic. The bank
       trace must show the read first.
   * - Response space counts grants in the bank pipeline
     - Hart 0 sends a 64-byte store and then a load to the same home. The
       bank grants both in consecutive cycles with room for one response, and
       the response queue overflows.
     - Bank pipeline test and NI loopback test: back-to-back requests of one
       partition with one free response entry. Checkers a_grant_space and
       a_response_queue.
   * - FENCE waits for the ACK (store counted done when injected instead)
     - Hart 1 issues a remote store and a FENCE. The FENCE completes before
       the store is performed at the home.
     - Top level: a remote store to a home whose bank is held busy, then
       FENCE, then a store to a flag that another hart polls. The polling
       hart must read the first store's value.
   * - A successful SC clears every reservation of the word
     - Hart 0 and hart 1 both hold a reservation of the word. Hart 1's SC
       succeeds, hart 0's reservation survives, and a later SC of hart 0
       would also succeed.
     - Top level and bank pipeline test: LR by hart 0, LR by hart 1 (other
       partition), SC by hart 1 succeeds, SC by hart 0 must fail.
   * - An AMO clears the reservations of the word
     - Hart 1 performs LR and then an AMO on the word. Its reservation
       survives the AMO, so a following SC would succeed.
     - Bank pipeline test: LR, AMOADD to the same word (same hart, and again
       from the other hart), then SC must fail.
   * - One packet at a time per VC at the home's response injection
     - With both partitions on level 0, the home starts the two-flit response
       of hart 0's 64-byte read and then sends hart 1's AMO response on the
       same VC. The read's second flit can no longer follow and the system
       deadlocks.
     - NI loopback test, scenario "shared level", with checker
       a_out_wormhole on the NI's outgoing link.
   * - Response space reserved before injection
     - Hart 0 issues two 64-byte reads with response space for one. The
       second response has no room at the requester.
     - NI loopback test, scenario "slow consumers": tprsp_ready is low four
       cycles in five while responses keep arriving. Checker a_rsp_owner and
       the credit checks.

19.3 Bank pipeline model
------------------------

model/nk_bank_pipe.m models one bank cycle by cycle: grant, modify and write
back stages, the RAM, the reservation table, the two rules of Section 8.8 and
an arbiter that may pick any waiting hart but must grant a hart it has
picked before any other. Harts issue reads, whole-word writes, narrow writes
(one half of a word), LR, SC and AMOs at any time. A word is two one-bit
halves, which is enough for every stale read and lost merge to change a
value. Reference state is updated atomically in grant order. The model checks
that every read sees the reference word, that no write is lost once nothing
is in flight, that every SC outcome equals the reference outcome, that two
racing SCs never both succeed, that the RAM is never accessed twice in one
cycle, and that a picked request is held for at most two cycles.

The runs are listed in the following table.

========================  ============  ==========  ==============
Configuration             States        Time        Result
========================  ============  ==========  ==============
2 harts, 2 words (file)   4,184,870     83 s        No error
3 harts, 1 word (copy)    505,000       11 s        No error
3 harts, 2 words          not finished  over 5 min  Cut down
========================  ============  ==========  ==============

The model leaves out three harts on two words, reset, the weighted order of
the arbiter, multi-word requests and the partition check. Weaker variants of
the rules, each applied to a copy of the model, gave the counterexamples in
the following table, and each became a directed test in test-smem.

=====================================  ===================================  ==========================
Variant                                Counterexample                       Directed test
=====================================  ===================================  ==========================
No same-word hold                      Narrow write, then a read of the     sw then lw
                                       word in the next cycle reads stale
Hold only after narrow writes          AMO, then another hart's SC of the   AMO then SC
                                       word in the next cycle reads stale
No write-back port rule                Read-modify-write, then a grant two  Write back against a grant
                                       cycles later meets the write back
SC keeps its hart's reservation        LR X, failed SC Y, then SC X         SC drops the reservation
                                       succeeds
=====================================  ===================================  ==========================
