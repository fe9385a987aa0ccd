Barbet-NVMe interface specification
====================================

Barbet-NVMe presents one NVMe controller per PCIe function, 64 in all (function 0 is the
physical function, 1 to 63 are virtual functions), and serves them from shared pools of 1,024
I/O queue pairs, 4,096 command slots, 256 PCIe read tags and a 1,024-entry translation cache.
This document gives everything that can be seen at the ports and registers of ``bnv_top``. The
reference model and the tests are written from it, and where the design and this document
disagree, the document decides which one is fixed. Widths, message layouts and codes are named
as in ``rtl/bnv_pkg.sv``.

The NVMe behaviour follows the NVM Express Base Specification 2.4. Section numbers below refer
to it.

Clock and reset
---------------

The block runs on one clock, ``clk``, with a target of 400 MHz. Every port is synchronous to it.
``rst_n`` is an active-low asynchronous reset. It is released inside the block through a
two-stage synchronizer, so the logic leaves reset on the second rising edge after ``rst_n`` goes
high.

While the logic is in reset every ready output (``pcie_rx_ready``, ``be_rsp_ready``,
``ats_in_ready``, ``apb_pready``, ``axi_bready``, ``axi_rready``) and every valid output is low, so
no port accepts or offers a transfer. The ready outputs other than ``be_rsp_ready`` are driven from
flops that the reset clears, and they rise on the first clock edge after the synchronized reset is
released (the third rising edge after ``rst_n`` goes high). A transfer offered in the first cycle
after the release is therefore held for one cycle under the handshake rules and accepted in the
next. ``be_rsp_ready`` is high only in a cycle in which the block takes the message offered on
``be_rsp``, and it depends combinationally on ``be_rsp_valid`` and ``be_rsp``. A reset clears all
controller state, every function returns to the disabled state, and the firmware registers return
to their reset values.

The block has one clock domain, so a reset of one domain alone is the same as a reset of the
whole block. Function resets (FLR, VF disable, CC.EN cleared and shutdown) are logical and are
described under `Function resets`_. They never touch ``rst_n``.

Parameters
----------

============ ======= =====================================================================
Parameter    Default Meaning
============ ======= =====================================================================
NUM_FUNC     64      Functions. Function 0 is the PF.
NUM_POOL     1024    Pooled I/O queue pairs.
NUM_TAG      4096    Command tracker entries.
============ ======= =====================================================================

The targets are measured at the default sizes. Smaller values are used by formal checks and by
the reduced-size layout. Message fields keep their full widths at every size.

Ports
-----

Every port of ``bnv_top`` is listed below. The Reset column gives the value of an output while the
logic is in reset. An output that travels with a valid is undefined while that valid is low, and
one marked X is undefined in reset too.

TLP streams
~~~~~~~~~~~

============== === ===== ============================================================= =====
Port           Dir Width Meaning                                                       Reset
============== === ===== ============================================================= =====
pcie_rx_valid  in  1     RX beat valid
pcie_rx_ready  out 1     RX beat accepted. High from the first edge after reset.       0
pcie_rx_data   in  512   RX beat, dword 0 in bits 31:0
pcie_rx_sop    in  1     First beat of a TLP
pcie_rx_eop    in  1     Last beat of a TLP
pcie_rx_dw_en  in  16    Valid dwords of the beat
pcie_rx_func   in  6     Function the TLP targets, valid on the sop beat
pcie_rx_bar    in  3     BAR hit, valid on the sop beat. 0 is BAR0.
pcie_tx_valid  out 1     TX beat valid                                                  0
pcie_tx_ready  in  1     TX beat taken by the core
pcie_tx_data   out 512   TX beat                                                        X
pcie_tx_sop    out 1     First beat of a TLP                                            0
pcie_tx_eop    out 1     Last beat of a TLP                                             0
pcie_tx_dw_en  out 16    Valid dwords of the beat                                       X
============== === ===== ============================================================= =====

Function sideband
~~~~~~~~~~~~~~~~~

All sideband inputs are levels except ``fn_flr_req``. Bit or field ``f`` belongs to function
``f``.

============= === ======== ================================================================ =====
Port          Dir Width    Meaning                                                          Reset
============= === ======== ================================================================ =====
fn_bme        in  64       Bus master enable
fn_vf_en      in  64       VF enabled. Bit 0 is ignored because the PF is always present.
fn_msix_en    in  64       MSI-X enable
fn_msix_mask  in  64       MSI-X function mask
fn_ats_en     in  64       ATS enable. When clear, DMA uses untranslated addresses.
fn_mps        in  64 x 3   Max payload size, PCIe encoding (0 is 128 bytes, 5 is 4,096)
fn_mrrs       in  64 x 3   Max read request size, same encoding
fn_rid        in  64 x 16  Requester ID of the function
fn_flr_req    in  64       One-cycle pulse that starts an FLR of the function
fn_flr_done   out 64       One-cycle pulse when the FLR has finished                        0
============= === ======== ================================================================ =====

ATS port
~~~~~~~~

============= === ========= ========================================================== =====
Port          Dir Type      Meaning                                                    Reset
============= === ========= ========================================================== =====
ats_req_valid out 1         Translation request valid                                  0
ats_req_ready in  1         Request taken
ats_req       out ats_req_t Function, untranslated page, write flag, request id        X
ats_in_valid  in  1         Response or invalidation request valid
ats_in_ready  out 1         High from the second cycle out of reset                    0
ats_in        in  ats_in_t  Response or invalidation request
ats_cpl_valid out 1         Invalidation completion valid                              0
ats_cpl_ready in  1         Completion taken
ats_cpl       out ats_cpl_t Function and invalidation id                               X
============= === ========= ========================================================== =====

Back end
~~~~~~~~

============ === ======== ============================================================= =====
Port         Dir Type     Meaning                                                       Reset
============ === ======== ============================================================= =====
be_cmd_valid out 1        Message to the back end valid                                 0
be_cmd_ready in  1        Message taken
be_cmd       out be_cmd_t COMMAND, XFER_DONE or ABORT                                   X
be_rsp_valid in  1        Message from the back end valid
be_rsp_ready out 1        Message taken                                                 0
be_rsp       in  be_rsp_t XFER, COMPLETE or ABORT_ACK
============ === ======== ============================================================= =====

AXI4 data buffer
~~~~~~~~~~~~~~~~

The block is an AXI4 manager on a 512-bit data bus with 32-bit addresses and 5-bit IDs. It uses
the channels ``aw``, ``w``, ``b``, ``ar`` and ``r`` with the signals ``axi_awid``,
``axi_awaddr``, ``axi_awlen``, ``axi_awsize``, ``axi_awburst``, ``axi_awvalid``,
``axi_awready``, ``axi_wdata``, ``axi_wstrb``, ``axi_wlast``, ``axi_wvalid``, ``axi_wready``,
``axi_bid``, ``axi_bresp``, ``axi_bvalid``, ``axi_bready``, ``axi_arid``, ``axi_araddr``,
``axi_arlen``, ``axi_arsize``, ``axi_arburst``, ``axi_arvalid``, ``axi_arready``, ``axi_rid``,
``axi_rdata``, ``axi_rresp``, ``axi_rlast``, ``axi_rvalid`` and ``axi_rready``, each with its
AXI4 meaning. In reset the valid and ready outputs are 0. The IDs, addresses, lengths, sizes,
bursts, write data, strobes and last are undefined then, as they are whenever their valid is low.

Firmware
~~~~~~~~

=========== === ===== ================================================================ =====
Port        Dir Width Meaning                                                          Reset
=========== === ===== ================================================================ =====
apb_psel    in  1     APB select
apb_penable in  1     APB enable
apb_pwrite  in  1     APB write
apb_paddr   in  16    Byte address
apb_pwdata  in  32    Write data
apb_prdata  out 32    Read data                                                        0
apb_pready  out 1     Ready. High in the access phase whenever out of reset.           0
apb_pslverr out 1     Set for an access to an unmapped address                         0
fw_irq      out 1     Firmware interrupt, a level                                      0
=========== === ===== ================================================================ =====

Handshakes
~~~~~~~~~~

Every valid/ready pair follows the AXI rule. Once valid is high it stays high, with the payload
unchanged, until the cycle in which ready is high. The block never makes its valid wait for the
other side's ready, and the testbench must not either. These rules are checked by assertions on
every port.

TLP streams
-----------

Both streams carry one TLP at a time, and every TLP starts on a beat boundary. The sop beat
carries only the header, in dwords 0 to 3 (``dw_en`` is ``000Fh`` for a 4DW header and ``0007h``
for a 3DW header). The payload starts in the next beat at dword 0 and is packed, so payload dword
``i`` sits in beat ``i / 16``, lane ``i mod 16``. On a payload beat ``dw_en`` marks the valid
dwords, which always form a run from lane 0. A TLP without payload is a single beat with sop and
eop both set. A 256-byte MWr therefore takes five beats. ``pcie_rx_valid`` may drop between the
beats of a TLP.

Header dwords use the bit positions of the PCI Express Base Specification, with DW0 in bits 31:0
of the beat.

====== ===================================================================================
Dword  Content
====== ===================================================================================
DW0    Fmt[31:29], Type[28:24], TC[22:20], TD[15], EP[14], Attr[13:12], AT[11:10],
       Length[9:0]
DW1    Memory requests: Requester ID[31:16], Tag[15:8], Last BE[7:4], First BE[3:0].
       Completions: Completer ID[31:16], Status[15:13], BCM[12], Byte Count[11:0].
DW2    64-bit memory requests: address bits 63:32. 32-bit memory requests: address bits
       31:2 in [31:2]. Completions: Requester ID[31:16], Tag[15:8], Lower Address[6:0].
DW3    64-bit memory requests: address bits 31:2 in [31:2].
====== ===================================================================================

TLPs sent by the block
~~~~~~~~~~~~~~~~~~~~~~

The block sends MRd (Fmt/Type ``00h`` or ``20h``), MWr (``40h`` or ``60h``), CplD (``4Ah``)
and Cpl (``0Ah``). A Cpl with status UR, sent for a register read that breaks the length rule,
has Length 0, Byte Count 4 and Lower Address 0. A memory request uses a 3DW header when address bits 63:32 are zero and a
4DW header otherwise. TC, Attr, TD and EP are zero. AT is ``10b`` on a memory request whose
address was translated through ATS and ``00b`` otherwise, and always ``00b`` on completions. The requester ID, and the completer ID of a
completion, is ``fn_rid`` of the function concerned. A Length field of zero means 1,024 dwords.

The block's reads use 8-bit tags from one pool of 256, split by owner. Tags 0 to 63 belong to the
SQ fetch engine, 64 to 95 to the PRP engine for list reads, and 96 to 255 to the DMA engine for
host-to-controller data. A tag is never reused while a completion for it can still arrive (see
`Read completion timeout`_).

TLPs received by the block
~~~~~~~~~~~~~~~~~~~~~~~~~~

Once ``pcie_rx_ready`` has risen after reset it stays high, so the block never stalls RX and
accepts one beat per cycle. The received TLPs are handled as follows.

=================================================== ==========================================
TLP                                                 Handling
=================================================== ==========================================
MWr to BAR0, 1 or 2 dwords within one aligned qword Register or doorbell write
MRd to BAR0, 1 or 2 dwords within one aligned qword Register read, answered by CplD
Any other MRd to BAR0                               Answered by a Cpl with status UR
CplD or Cpl whose tag is in use                     Passed to the owner of the tag
Anything else                                       Dropped and counted
=================================================== ==========================================

A 1-dword request must have Last BE zero, and a 2-dword request must be qword aligned with both
byte enables non-zero. Dropped TLPs include those for other BARs or for a function number of
NUM_FUNC or more, messages, I/O and configuration requests, poisoned requests (EP set), MWr that
break the length rule, MRd longer than one beat and any beat sequence with broken sop and eop
framing. A sop that arrives inside a TLP ends the cut TLP, which
counts as one drop. Completion beats already passed on for it are not recalled, and the owner's
read timeout covers the missing rest. A beat without sop outside a TLP is dropped, as are the beats
after it up to and including the next eop, and together they count as one drop. A sop beat among
them starts a new TLP as usual. Each dropped TLP increments the firmware register
``RX_DROP_COUNT`` once.

The host may have at most 16 register reads outstanding toward the block, which matches the
non-posted credit the core advertises.

Completions for the block's reads may be split at the 64-byte read completion boundary.
Completions of different tags arrive in any order and completions of one tag arrive in address
order. The owner of the tag checks the requester ID against the function that issued the read,
the completion status and the byte count. A completion that fails a check, or a status other than
Successful Completion, ends the read with an error as described for each owner. A completion
for a tag with no read outstanding is dropped by the owner without being counted.

A poisoned completion (EP set) whose byte count is within its own payload, or that has no data,
carries the end of its read. It is passed to the owner with its status changed to Completer Abort,
so the read ends with an error at once and its tag is not quarantined. A poisoned completion with
more of its read still to come is dropped and counted like any other dropped TLP. The next
completion of that read then fails the byte count check and ends the read, and the tag is
quarantined until the read's last completion arrives. For example, when a 512-byte read is answered
by four 128-byte completions and the second one is poisoned, the second is dropped, the third ends
the read with an error, and the fourth ends the quarantine.

Function sideband
-----------------

``fn_bme``, ``fn_msix_en``, ``fn_msix_mask``, ``fn_ats_en``, ``fn_mps``, ``fn_mrrs`` and
``fn_rid`` are sampled when used. A change takes effect for requests issued after it.
``fn_flr_req`` starts an FLR of the function, and ``fn_flr_done`` pulses once when the function
has been reset. A falling edge of ``fn_vf_en`` for a VF runs the same reset. Clearing ``fn_bme``
while the function is enabled is a fatal error of that function (see `Controller fatal status`_).

Bus master cutoff
~~~~~~~~~~~~~~~~~

No request of function f starts later than 8 cycles after the first cycle in which ``fn_bme[f]``
is low. A request is a memory write of data, a CQE or an MSI-X message, a memory read, or a
translation request on the ATS port. A TLP starts in the first cycle its sop beat is offered on
TX (``pcie_tx_valid`` and ``pcie_tx_sop`` high), and a translation request starts when
``ats_req_valid`` rises for it. A TLP whose sop beat was offered earlier is sent to its end.

Requests that are cut off are accounted for as follows. A data MWr or MRd that is not sent ends
its transfer with Data Transfer Error, its translation is released as if it had been sent, and
the transfer is answered with XFER_DONE as usual. A CQE or MSI-X message that is not sent is
never sent later. Translation requests of a function in reset or with ``fn_bme`` low are not
sent.

The transmit port is the last place where the rule is applied. A request whose function has had
``fn_bme`` low since the previous cycle is cut at the moment its header beat would be offered, so
a TLP granted earlier but held behind a TX stall is cut as well. Its beats never appear on the
port, and a cut MRd is reported to the owner of its tag, which ends the read at once.

Register map (BAR0)
-------------------

Each function has its own 32 KiB BAR0 with the layout below. Offsets are in bytes. 32-bit and
64-bit accesses are accepted and byte enables apply to every writable field. A 64-bit register
can also be accessed as two 32-bit halves. Offsets not listed read zero and ignore writes.

=========== =============== ==================================================================
Offset      Name            Access
=========== =============== ==================================================================
0000h       CAP             Read only, 64 bits
0008h       VS              Read only
000Ch       INTMS           Reads zero, writes ignored (only MSI-X is supported)
0010h       INTMC           Reads zero, writes ignored
0014h       CC              Read and write
001Ch       CSTS            Read only
0020h       NSSR            Reads zero, writes ignored
0024h       AQA             Read and write
0028h       ASQ             Read and write, 64 bits
0030h       ACQ             Read and write, 64 bits
1000h+8q    SQ q tail       Doorbell, reads zero
1004h+8q    CQ q head       Doorbell, reads zero
4000h       MSI-X table     32 entries of 16 bytes
5000h       MSI-X PBA       32 bits, the upper half of the qword reads zero
=========== =============== ==================================================================

While an FLR or VF disable of a function is in progress, its register accesses are dropped and
a read returns zero with Successful Completion status. During a controller reset (CC.EN cleared
or shutdown) registers are read and written as usual.

CAP
~~~

=========== ======= ======================================================================
Bits        Field   Value
=========== ======= ======================================================================
15:0        MQES    Firmware register ``CAP_MQES``, reset FFFFh (65,536 entries)
16          CQR     1. Queues must be physically contiguous.
18:17       AMS     01b. Weighted round robin with urgent class is supported.
31:24       TO      Firmware register ``CAP_MISC.TO``, reset 28h (20 s)
35:32       DSTRD   0. Doorbells are 4 bytes apart.
36          NSSRS   0
44:37       CSS     01h. The NVM command set.
51:48       MPSMIN  0 (4 KiB)
55:52       MPSMAX  Firmware register ``CAP_MISC.MPSMAX``, reset 4 (64 KiB)
other       none    0
=========== ======= ======================================================================

VS reads ``0002_0400h``.

CC
~~

=========== ======= ======================================================================
Bits        Field   Behaviour
=========== ======= ======================================================================
0           EN      Enable. See `Controller enable`_.
6:4         CSS     Command set. Must be 000b at enable.
10:7        MPS     Memory page size, 4 KiB << MPS. Must not exceed CAP.MPSMAX at enable.
13:11       AMS     Arbitration. 000b round robin, 001b weighted round robin with urgent.
15:14       SHN     Shutdown notification. 01b normal, 10b abrupt.
19:16       IOSQES  I/O SQ entry size. Must be 6 when an I/O SQ is created.
23:20       IOCQES  I/O CQ entry size. Must be 4 when an I/O CQ is created.
other       none    Read zero
=========== ======= ======================================================================

While CC.EN is 1 a write changes only EN and SHN, and the other fields keep their values. CC
resets to zero.

CSTS
~~~~

=========== ======= ======================================================================
Bits        Field   Meaning
=========== ======= ======================================================================
0           RDY     Ready
1           CFS     Controller fatal status
3:2         SHST    00b normal, 01b shutdown in progress, 10b shutdown complete
other       none    0
=========== ======= ======================================================================

AQA, ASQ and ACQ
~~~~~~~~~~~~~~~~

AQA holds ASQS in bits 11:0 and ACQS in bits 27:16, both zero-based. ASQ and ACQ hold the
admin queue base addresses, and their bits 11:0 always read zero. Writes to AQA, ASQ and ACQ are
ignored while CC.EN is 1. All three reset to zero.

Queues
------

Queue numbering
~~~~~~~~~~~~~~~

Inside the block every SQ and CQ has a global number from 0 to NUM_FUNC + NUM_POOL - 1. Numbers
0 to NUM_FUNC - 1 are the admin queues of functions 0 to NUM_FUNC - 1, and number NUM_FUNC + k is
pool pair k. Firmware gives each function a contiguous range of the pool (``POOL.BASE`` and
``POOL.COUNT``). Host queue ID q of function f maps to global number f when q is 0, and to
NUM_FUNC + BASE + q - 1 when q is between 1 and COUNT. Pool pair k holds SQ k and CQ k, and an
SQ may bind to any CQ of its own function. As an example, with the reset pool ranges function 3
owns pool pairs 48 to 63, and its host SQ 2 is global SQ 64 + 48 + 1 = 113.

Ring rules
~~~~~~~~~~

Queue sizes are zero-based, so a size field of S gives S + 1 entries. A queue is empty when head
equals tail and full when the tail is one entry behind the head, following section 3.3.1 of the
NVMe specification. The block keeps one slot of every CQ free in this way. The smallest queue
has 2 entries and the largest 65,536.

Doorbells
~~~~~~~~~

The SQ tail doorbell of host queue q is at 1000h + 8q and the CQ head doorbell at 1004h + 8q. A 64-bit write at 1000h + 8q carries both, and the SQ tail is applied first. A doorbell dword
counts only when all four of its byte enables are set, and its value is bits 15:0. A write with
only some of them set is ignored. Doorbell writes are accepted at one TLP per cycle for every
function at once. A host queue ID whose pool entry would lie beyond the pool is a queue that
does not exist.

A doorbell write is valid when the queue exists and the value is below the queue's entry count.
For an SQ tail the value must also not move the tail backwards past the fetch head, that is,
counting forward from the fetch head the new tail must not lie before the current tail. For a CQ
head the value may advance the head by at most the number of CQ slots currently reserved. An
invalid write is dropped. The first invalid value of each function is recorded for firmware
(``BADDB_VALUE`` and ``BADDB_STATUS``) with a sticky flag, which raises a single
``EV_BAD_DOORBELL`` event until firmware clears it. Later invalid writes of that function are
dropped without another event while the flag is set, so a flood of bad doorbells cannot fill the
event queue. Doorbell writes are dropped without a record while the function is not enabled.

Controller enable
-----------------

When the host writes CC.EN from 0 to 1 the block checks that ASQS and ACQS are at least 1,
CC.MPS does not exceed CAP.MPSMAX and CC.CSS is 000b. If a check fails CSTS.CFS is set and
CSTS.RDY stays 0. Otherwise the admin queue pair is created from AQA, ASQ and ACQ, with its
tail, head and phase state initialised (CQ phase 1), and then CSTS.RDY is set. The admin SQ is served in the urgent class and the admin CQ uses
interrupt vector 0 with interrupts enabled. IOSQES and IOCQES are checked when I/O queues are
created. After ``rst_n`` the block clears its queue tables for 1,088 cycles, and an enable in
that time completes after the clear.

Admin commands executed in hardware
-----------------------------------

Create I/O CQ (05h), Create I/O SQ (01h), Delete I/O SQ (00h) and Delete I/O CQ (04h) are
executed by the block and never reach the back end. Every other admin command, including
Asynchronous Event Request, is passed to the back end as a COMMAND. The checks are made in the
order listed, and the first that fails gives the status.

Create I/O CQ
  QID (CDW10 bits 15:0) of 0, above the function's pool count, or of an existing CQ gives Invalid
  Queue Identifier. QSIZE (CDW10 bits 31:16) of 0 or above CAP.MQES gives Invalid Queue Size.
  PC (CDW11 bit 0) of 0 gives Invalid Field in Command. IEN (CDW11 bit 1) set with IV (CDW11
  bits 31:16) of 32 or more gives Invalid Interrupt Vector. PRP1 with any of bits 11:0 set, or
  CC.IOCQES other than 4, gives Invalid Field in Command.

Create I/O SQ
  QID of 0, above the pool count, or of an existing SQ gives Invalid Queue Identifier. QSIZE of
  0 or above CAP.MQES gives Invalid Queue Size. PC of 0 gives Invalid Field in Command. CQID
  (CDW11 bits 31:16) of 0 or of a CQ that does not exist gives Completion Queue Invalid. PRP1
  with any of bits 11:0 set, or CC.IOSQES other than 6, gives Invalid Field in Command. QPRIO
  (CDW11 bits 2:1) sets the priority class.

Delete I/O SQ
  QID of 0 or of an SQ that does not exist gives Invalid Queue Identifier. Commands of the SQ
  that are still in flight are aborted and complete with status Command Aborted due to SQ
  Deletion before the Delete completes. SQEs not yet granted for fetch when the deletion starts
  are dropped without a CQE.

Delete I/O CQ
  QID of 0 or of a CQ that does not exist gives Invalid Queue Identifier. A CQ that still has
  SQs bound to it gives Invalid Queue Deletion.

A created queue starts with tail 0, head 0 and, for a CQ, phase 1. This holds when a queue
number is deleted and created again, and for the admin queues after CC.EN has been cleared and
set again.

Command flow
------------

When the host writes an SQ tail doorbell, the block fetches the new SQEs in reads of up to eight
entries (never crossing the ring wrap or a 4 KiB boundary), and for each SQE sends one COMMAND to
the back end. The back end moves data by asking for transfers (XFER), and the block answers each
with XFER_DONE. The back end then sends COMPLETE, and the block writes the CQE to the SQ's CQ and
sends an MSI-X message when the CQ has interrupts enabled.

Commands of one SQ reach the back end in SQ order. Commands of different SQs, and of different
functions, may be interleaved in any order chosen by the arbitration (see `Arbitration`_).
An SQ is granted again only while fewer than 32 of its SQEs are being fetched, so it may have
several fetch reads outstanding (up to 32), and their MRds may leave in any order. For
example, when several fetches of one SQ wait for the same page translation, the cache may hand
the translation to them in any order, and the fetch of SQ slots 8 to 15 can be sent before that
of slots 0 to 7. The SQEs still reach the back end in SQ order. An SQ held at the limit is granted
again at most 12 cycles after the arbiter takes the fetch done that brings it below the limit,
when the arbiter has no other work.
Completions of different commands may be posted in any order, and the block posts a CQE only
after every XFER_DONE of that command has been sent, so the data of a command always precedes
its CQE on the TX stream.

Back-end interface
------------------

Every message is one beat on its stream.

Block to back end (``be_cmd_t``)
  COMMAND carries the tag, the function, the host SQID and the 64-byte SQE unchanged (the CID is
  SQE DW0 bits 31:16). XFER_DONE carries the tag and a status. ABORT carries the function, the
  scope (``abort_sq`` is 0 for the whole function and 1 for one SQ), the host SQID for an SQ
  scope and a sequence number.

Messages on ``be_cmd`` leave in the order the block produces them, with one exception. The
COMMAND of an express grant goes ahead of the messages already waiting for the port, except a
waiting message with its own tag (the XFER_DONE of the tag's previous command), and a message
already offered with ``be_cmd_valid`` stays until it is taken. An XFER_DONE therefore always
reaches the back end before a later COMMAND with its tag, and an ABORT always follows the
COMMANDs of its scope, because no COMMAND of a scope is produced after its ABORT. For example,
with three COMMANDs waiting behind a stalled back end, an express COMMAND that arrives next is
taken second, right after the one already offered.

Back end to block (``be_rsp_t``)
  XFER carries the tag, the direction (``to_ctrl`` is 0 for controller-to-host, used by host
  reads, and 1 for host-to-controller), the byte offset within the command's data, the length in
  bytes, the command's total data length and the buffer address. COMPLETE carries the tag, the
  status and DW0 and DW1 of the CQE. ABORT_ACK carries the sequence number of the ABORT it
  answers.

The back end must keep these rules.

* A command has at most one XFER outstanding (sent and not yet answered by XFER_DONE).
* The XFERs of a command cover its data in ascending, contiguous order starting at offset 0.
  Offset and length are multiples of 4, and the length is not zero.
* ``total`` is the command's full data length and is the same in every XFER of the command.
* ``buf_addr`` is 64-byte aligned.
* A data buffer is reused only after the XFER_DONE for it.
* COMPLETE may arrive before the last XFER_DONE. The block holds it.
* The back end can hold all 4,096 commands, so it deasserts ``be_cmd_ready`` only briefly.

The block answers every XFER with exactly one XFER_DONE. The status is Successful Completion,
Data Transfer Error (translation failure, completion error or timeout, AXI error, bus master
disabled), Invalid PRP Offset, or Command Abort Requested for a transfer stopped by an abort.
A transfer keeps the status of the first stop or error that ended it, and nothing that arrives
later changes it. For example, when a function is reset while the translation of a transfer's
data page is outstanding, the cache drops that miss and fails the translation, but the transfer
still ends with Command Abort Requested.

A command's CQE carries the back end's status, unless a transfer of the command ended with an
error, in which case the first such error replaces it.

Aborts
~~~~~~

An ABORT is sent for a function when it is reset and for an SQ when it is deleted. From that moment
the commands of the scope are aborted. A transfer in progress for one of them stops at the next TLP
boundary, waits for its outstanding reads and is answered with XFER_DONE and status Command Abort
Requested. An XFER for an aborted command is answered at once in the same way, and a COMPLETE for
it is discarded. An XFER that is still queued in the DMA engine when its command is aborted is
answered without taking a transfer context. The queued XFERs of a function in reset are answered
ahead of every other function's transfers, one every other cycle, so the reset never waits for
contexts that other functions hold. The back end answers ABORT with ABORT_ACK after it has sent its
last message for the commands of that scope. An aborted command's tag is freed only after the
ABORT_ACK has arrived and the command has no XFER outstanding, so neither side can still send a
message for it. Commands of a deleted SQ then complete with Command Aborted due to SQ Deletion. A
command whose COMPLETE arrived before the ABORT may instead complete as usual, and its CQE can then
be posted before the ABORT_ACK. Commands of a reset function produce no CQE.
An SQE of an SQ whose deletion has started is completed at once with Command Aborted due to SQ
Deletion and never reaches the back end. One SQ deletion is carried out at a time.

Data transfers
--------------

Transfer order
~~~~~~~~~~~~~~

The block has 16 transfer contexts, and a function may hold at most ``XCTX_LIMIT`` of them. Queued
XFERs start by deficit round robin across functions, counted in 64-byte lines, with a quantum of
``ARB.WEIGHT`` x 4 KiB. Every XFER that moves data is charged its length in lines when it starts,
whichever way it starts, with one exception given below for light functions. The turn stays with a
function while it can take a context and has deficit left. A function at its context limit is
skipped and keeps its deficit, so it is served again in the same round once one of its own transfers
ends. Inside a function, XFERs start in the order they arrived.

A round ends when no function that can take a context has deficit left and no function holds the
round. A function holds the round while it has XFERs queued, deficit left and a transfer in a
context or in the park store, cannot take a context, and has an ``XCTX_LIMIT`` no lower than that
of the turn holder. A held round also ends once the condition for a share round below is met.
Every function with queued XFERs then adds its quantum, up to two quanta, and keeps a debt, while
a function with no queued XFER loses a positive deficit. Functions at their context limit keep
their deficit, so rounds end about as often as their transfers do.

We hold the round because the movers serve transfers and not functions. For example, when
functions 1 to 3 of weight 1 keep 4 KiB XFERs queued with ``XCTX_LIMIT`` at 4, each of them sits
at its limit, and without the hold the one whose transfers happen to move fastest would end every
round and start more than its share. A function below the turn holder's limit is kept under its
share by its own limit, and waiting for it would only leave the link idle.

A function is light while it holds at most one I/O command in the controller. A command is held
from the SQE fetch until its tracker entry is freed after its CQE. Admin commands, an outstanding
Asynchronous Event Request among them, do not count. Every other function is backlogged and is held
to its share by the rules that follow. The command tracker keeps the flag per function, and the DMA engine sees
it one cycle after the tracker does. For example, a function at queue depth 1 is light, and one with
64 commands outstanding is backlogged however soon each of them is granted.

A function is waiting alone while it is backlogged, has no transfer in a context or in the park
store, exactly one XFER queued and no positive deficit. Its lone XFER does not end a round, and the
function is paid its quantum only at the end of a share round. A function with nothing queued and a
debt is also paid only then, and such a payment takes it no higher than zero. A share round ends at
the first round end at which either no function is active other than those waiting alone, or the
data moved since the previous share round has reached the sum of the quanta of the functions that
are active or in debt. A function waiting alone ends the round itself once either holds.

A function is active while it has an XFER queued or a transfer in a context or in the park store,
and the weight sum of the functions that are active or in debt is taken again every 64 cycles.
The data moved is counted in 64-byte lines per TLP, for every function and both directions. A
cycle in which no transfer has a translated segment waiting to be moved, no MWr is offered to TX
and no read completion is taken counts as 0.625 lines, close to the Gen5 x4 payload rate of 39.4
bytes per cycle, so a function beside stalled ones is paid as if they had used the link. For
example, with four active functions of weight 1 a share round ends once 16 KiB have been moved,
which takes about 416 cycles on a busy link.

Two of the contexts are kept for express XFERs. An XFER is express when its function has no transfer
in a context or in the park store and no other XFER queued, and the function is either light or
has a debt of at most one quantum. A light function is charged for an XFER only when its debt is
at most one quantum as the XFER starts, so it carries at most one quantum and one XFER of debt when
it becomes backlogged. Every other XFER, and every parked transfer that resumes, takes a context
only while more than two are free, so a function holds at most 14 contexts whatever its
``XCTX_LIMIT``. An express XFER takes any free context. It starts outside the turns, after the flush
of a function in reset and ahead of the turn holder, lowest function number first, and the turn
stays where it was. An express XFER that its own function's turn reaches first starts as usual. For
example, when functions 0 to 3 each keep 64 XFERs queued with ``XCTX_LIMIT`` at 4, they hold 14
contexts between them, and a 4 KiB XFER of function 4 at queue depth 1 takes one of the two free
contexts a few cycles after it arrives instead of waiting for one of their transfers to end.

This order matters for the shares. The arbiter's per-function cap holds each function to about
its weighted share of the admission window, so over time a function is granted no faster than its
transfers start. For example, with 64 backlogged functions of weights 1 to 8 and 4 KiB reads,
a weight-8 function must start 8 transfers per round while it may hold only 4 contexts.

A function whose back end sends its next XFER only after its previous command has completed has
each XFER either express or waiting alone. At weight 1 its first two 4 KiB XFERs start as express
and leave a debt of two quanta, and from then on each XFER waits for the end of a share round,
which pays one quantum. Beside three backlogged functions of weight 1 it therefore moves 4 KiB in
every 16 KiB, which is its share. This holds whenever the function has a second command in the
controller, whether that command waits in its SQ, at the back end or in the DMA engine. A function
at queue depth 1 is light instead, so each of its XFERs starts as express in any debt and never
waits for a share round.

A transfer that waits long for the translation of a data page gives up its context. This
happens once the translation has been outstanding for 64 cycles, while the transfer has no PRP
chunk open and nothing in either data mover, and only when at most the two reserved contexts are
free and either another function waits for a context or a parked transfer is ready to resume. An
express XFER counts as waiting only when no context is free. The transfer's state
then goes to a park store, which holds up to 48 transfers. A parked transfer still counts against
its function's ``XCTX_LIMIT``, and while a function has a parked transfer whose translation is
outstanding, the turn skips it and it keeps its deficit, as at its context limit. Once the
translation is answered, the transfer takes the next free context ahead of every queued XFER and
goes on where it stopped, and its next chunk is walked from the tag's cursor. While it waits for a
context outside the reserve, express XFERs still take the reserved ones. A parked transfer
that was stopped, or whose translation was refused, is answered with XFER_DONE straight from the
park store without a context, and a good translation it holds is released once. For example,
when functions 0 to 3 hold the 14 unreserved contexts with transfers whose data pages miss,
function 5's next XFER at queue depth 64 takes a context as soon as one of those transfers has
waited 64 cycles, instead of after a whole ATS round trip, and functions 0 to 3 start no further
transfer until their answers arrive.

PRP walk
~~~~~~~~

The memory page size is 4 KiB << CC.MPS. Given PRP1, PRP2 and the command's total length
``total`` (from the XFER), the data pointers are found as follows, following section 4.3.1 of
the NVMe specification.

1. PRP1 must be dword aligned and may carry any offset within its page.
2. If the data ends within PRP1's page, PRP2 is not used.
3. Otherwise, if the data ends within the next page, PRP2 is a data pointer and must be page
   aligned.
4. Otherwise PRP2 points to a PRP list. It must be qword aligned and may carry an offset. Each
   list entry is a page-aligned data pointer. When more data remains than the entries left in a
   list page can cover, the last qword of that page points to the next list page instead. That
   pointer is an entry of the list too, so it must be page aligned.

The decision in steps 2 to 4 uses ``total``, never the length of one XFER, so a command that the
back end splits into several XFERs is walked the same way. Each XFER continues the walk where the
previous one of the command stopped. A misaligned pointer ends the transfer with Invalid PRP
Offset, and the rest of the block is unaffected.

List entries are read in blocks of up to 512 bytes that never cross the end of a list page, and
the next block is requested when half of the current one is used. A failed list read ends its
transfer with Data Transfer Error when the walk needs an entry of that block. A prefetched block
that the transfer does not reach leaves it unaffected.

No list read of a transfer is sent after its XFER_DONE. The DMA engine marks a transfer context
live while it holds a transfer that has neither ended nor been stopped (``dma_prp_ctx_live``),
and the PRP engine reads lists only for live contexts. A transfer is stopped by an abort, a
function reset, a cleared bus master enable or a fatal function, and it fails on an AXI error, a
failed data read or a refused translation of a data page. The DMA engine asks the PRP engine for
the segments of a transfer in pieces of up to 4 KiB, and the XFER_DONE waits until the piece it
asked for last is complete. A stopped walk therefore still reads a list block when it has no
entries left and needs one to complete that piece, but it prefetches no further block. A list read
is offered to TX only while its walk has a piece open, and the walk does not go on until the read
has left the block (``pcie_tx_valid`` and ``pcie_tx_ready`` on its header beat) or has been cut at
the bus master cutoff, so the piece cannot complete before that. This holds for a transfer that
completes, one whose walk fails and one that the DMA engine stops, however long ``pcie_tx_ready``
stays low. A block chosen between two pieces waits for the next piece and is dropped if the
context stops being live first.

The walk is not kept from one XFER to the next, so each XFER of a command that the back end
splits reads its current list block again. For example, when a 1 MiB command with a page-aligned
PRP1 and 4 KiB pages is split into two XFERs of 512 KiB, the second one reads the list again from
the entry for its first page, the 128th entry of the list.

When the PRP engine ends a transfer with an error (Invalid PRP Offset, Data Transfer Error or
Command Abort Requested), no further list read is sent for that transfer. A list block that was
chosen but not yet sent is dropped. A transfer that fails at its start (PRP1 not dword aligned, or
an XFER that does not begin where the command's previous XFER stopped) reads no list at all. For
example, when the 20th entry of a command's list is not page aligned and the translation of the
next list block is still pending as the walk reaches it, the command completes with Invalid PRP
Offset and no read of its list follows the CQE.

Controller-to-host transfers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block reads the buffer over AXI and writes host memory with MWr TLPs. An MWr never crosses a
4 KiB boundary or exceeds the function's max payload size. XFER_DONE is sent once the last MWr of
the transfer has been taken by the TX port's arbiter.

Planned MWr wait for TX in one of two staging rings of 8 KiB each, and each ring sends its MWr in
the order they were planned. The express ring takes the segments that start in the first 4 KiB of a
transfer whose function has no other transfer in a context or queued in the DMA engine, which is the
case for a function at queue depth 1 and for one whose back end sends one XFER at a time. Every
other segment goes to the bulk ring. The transfer has already started under the rules of
`Transfer order`_, which hold every backlogged function to its share, so the express ring speeds up
a function's transfers but does not let it start more of them. Transfer contexts with a translated
segment are planned in turn, and a context keeps the turn until its whole segment (at most 4 KiB) is
planned, unless its ring is full while a context bound for the other ring waits.

A backlogged function (see `Transfer order`_), such as one whose back end sends one XFER at a time,
has its express MWr planned only while fewer than 16 lines (1 KiB) of the express ring are in use. A
context bound for the express ring whose function is light takes the turn from any other context,
unless the context that has the turn is such a context too. For example, when a function at queue
depth 1 offers a 4 KiB segment just after the serial function's 4 KiB segment has taken the turn,
its MWr are planned next and wait behind at most 15 lines and one more MWr of the serial function,
instead of the whole segment.

When both rings have an MWr whose data is in, the express ring sends four MWr for each one of the
bulk ring. Buffer reads for the express ring are issued first. The bulk ring keeps at most 32
lines (2 KiB) of reads outstanding, plus the burst that crosses the limit. While express reads are
outstanding and the bulk ring has 16 lines of data waiting for TX, it keeps at most 8. The MWr of
one segment leave in order, so the MWr that carries the segment's translation release leaves last.
MWr of different segments, even of one transfer, may leave in either order.

For example, when function 0 has filled the bulk ring with 4 KiB segments and function 1, at queue
depth 1, offers a 4 KiB segment at an MPS of 256 bytes, function 1's 16 MWr leave behind the MWr
of function 0 already on its way, with one of function 0's MWr after every four of its own. Before
its first MWr can leave, function 1's buffer reads wait only for the few bulk reads outstanding.

Host-to-controller transfers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block reads host memory with MRd TLPs of at most the function's max read request size, never
crossing a 4 KiB boundary, and writes the data into the buffer over AXI. A read is issued only
when its tag and its space in the completion buffer are reserved, so completions are always
accepted at line rate and posted writes from the host never wait behind reads. XFER_DONE is sent
after the last AXI write response of the transfer.

The completion buffer holds 128 blocks of 256 bytes, each four 64-byte lines, and data reads use
tags 96 to 255. A read takes the blocks that cover its lines at the buffer address, so a 512-byte
read at a line-aligned address takes two blocks and a read of 4 KiB takes sixteen. A read is an
express read when it starts in the first 4 KiB of a transfer whose function has no other transfer in
a context or queued in the DMA engine, which is the rule of the express ring for controller-to-host
transfers. As there, the transfer has already started under the rules of `Transfer order`_. Every
other read is a bulk read. Contexts with an express read are planned first, and a context with a
bulk read waiting gets one turn after every four express turns. Reads whose data has all arrived are
written to the buffer express reads first.

An express read takes one of the tags 248 to 255 while one is free, else any free tag, and it may
use every free block. Bulk reads never take tags 248 to 255, and a bulk read is issued only while
at least sixteen blocks stay free after it has taken its own.

The host may answer the reads it holds in any order, so every bulk read that falls due beside an
express read can delay it. Express reads of a transfer of at most 4 KiB therefore hold bulk reads
back. For 2,048 cycles after such an express read is issued, bulk reads are paced by a credit
that grows by 5/16 of a line per cycle (20 bytes per cycle) up to 16 lines. A bulk read is issued
only while the credit is not negative, and it takes its lines from the credit. Such an express
read also stops bulk reads for 192 cycles, and at most one such stop begins in any 512 cycles. An
express read of a longer transfer does neither, because the rest of that transfer is read as bulk
reads.

A read returns its blocks as soon as its own data has been written over AXI or the read has
failed, whatever other reads are doing, at one block per cycle. A read whose completion is lost
therefore holds only its own blocks until ``READ_TIMEOUT``. Because bulk reads always leave sixteen
blocks free, an express read of up to 4 KiB finds its blocks whenever no other express read holds
any. For example, when two functions keep the buffer full with 4 KiB writes and a third function
at queue depth 1 starts a 4 KiB write at an MRRS of 512 bytes, its eight MRd take the reserved
tags and sixteen blocks at once. The next bulk read follows 192 cycles after the first of them, and bulk
reads then go on at 20 bytes per cycle.

Read completion timeout
~~~~~~~~~~~~~~~~~~~~~~~

A read whose completion has not fully arrived within ``READ_TIMEOUT`` cycles ends with an error.
Its tag is quarantined until the completion arrives, which is then dropped, or until a further
``QUARANTINE_TIMEOUT`` cycles pass. A late completion can never be taken as data for a new read.
A quarantined tag keeps only itself out of use. The transfer context or SQ that issued the read is
free for other work as soon as the read has ended, and later reads take other free tags of the
owner's range. For example, a PRP list read takes any free tag of 64 to 95, whichever transfer
context it serves. A PRP list read that is still open when its transfer ends frees its transfer
context at once. The read keeps its tag, its completion is dropped on arrival, and its tag is
quarantined as above if the completion has not fully arrived within ``READ_TIMEOUT`` cycles of the
read's issue.

An MRd cut at the bus master cutoff never reaches the host, so no completion can come for it. Its
read ends with an error within 160 cycles of the cut, without waiting for ``READ_TIMEOUT``, and
its tag is freed without quarantine.

AXI use
~~~~~~~

Bursts are INCR with size 6 (64 bytes per beat), at most 64 beats long, and never cross a 4 KiB
boundary. Addresses are 64-byte aligned. The ID is the index of the transfer context that made the
request. Each host read is written with a burst of its own, whose strobes cover exactly the read's
bytes. A buffer line that takes bytes from two host reads is therefore written twice with partial
strobes. This happens, for example, at every host page boundary when the offset of PRP1 is not a
multiple of 64. An error response (SLVERR or DECERR) ends the transfer with Data Transfer Error.

Translation
-----------

When ``fn_ats_en`` is set for a function, every host address the function's DMA uses (SQ
fetches, PRP list reads, data, CQE writes) is translated through the block's translation cache,
and the TLP is sent with AT set to ``10b``. MSI-X messages are never translated. When
``fn_ats_en`` is clear, untranslated addresses are used.

ATS messages
~~~~~~~~~~~~

A translation request (``ats_req_t``) carries the function, the 4 KiB page (address bits 63:12),
whether write permission is needed and an id from 0 to 31. At most 32 requests are outstanding, at
most 8 of them for one function, and ids are unique among them. The core answers each request exactly once on ``ats_in`` with
``inval`` clear, the same id, a status and, on success, the translated page and its read and
write permissions. Status ATS_FAIL, ATS_DENIED, or a success without the needed permission makes
the translation fail for every DMA that waited on it.

An invalidation request arrives on the same ``ats_in`` stream with ``inval`` set, an id from 0
to 31, the function, the first page and ``range_log2``. It covers the naturally aligned block of
2^range_log2 pages that holds the first page, and a ``range_log2`` of 52 or more covers every page
of the function. The core has at most 32
invalidations outstanding and uses unique ids. The block answers each with one ``ats_cpl``
carrying the function and the id.

Responses and invalidation requests are one ordered stream, so a response that arrives after an
invalidation reflects the new mapping. ``ats_in_ready`` stays high, so the stream never waits for
one function's invalidation.

Translation requests are sent only for a function that is out of reset and has ``fn_bme`` set. A
request of function f never starts (``ats_req_valid`` rising for it) later than 8 cycles after
the first cycle in which ``fn_bme[f]`` is low, or after the function's reset has started. A
request already offered on the port stays valid until it is taken, as the handshake rule
requires, and its response is handled as usual. Misses of a function in reset or with bus
mastering off that have no request on the port yet are dropped, and every DMA that waited on
them gets a failed translation. The DMA still carries the generation it was issued under, so
after a reset its owner discards the answer, and with bus mastering off the transfer ends with
Data Transfer Error.

Invalidation rule
~~~~~~~~~~~~~~~~~

The block sends ``ats_cpl`` for an invalidation only after every TLP that used a translation
delivered before the invalidation arrived has left the block: the last beat of every such MWr has
been taken on the TX port, and the last completion of every such MRd has arrived or the read has
timed out (its late completion is then dropped, so its data can never be used). No TLP sent
after the ``ats_cpl`` uses a translation the invalidation covered. The core in turn sends the
invalidation completion toward the host only after every TX TLP it took before ``ats_cpl``.

Cache
~~~~~

The cache holds 1,024 translations in 128 sets of 8 ways. Each function owns a range of sets
given by firmware (``CACHE.BASE`` and ``CACHE.LOG2``, two sets per function at reset), and its
translations are placed only in its own sets, so one function can never evict another's
entries. Translations that miss share one outstanding request per page. An invalidation that
covers the page of a request the core has already taken (in the same cycle or earlier) ends the
sharing. That request still answers the translations waiting on it, but its answer is not
cached, and a later miss on the page sends a new request. A request taken after the
invalidation arrived is shared as usual. A cached translation without the permission a request
needs is dropped and requested again. Clearing ``fn_ats_en`` discards the function's cached
translations. This and a reset of the function also end the sharing of the function's outstanding
requests, as an invalidation does. Such a request still answers the translations waiting on it,
its answer is not cached, and a later miss on the page sends a new request.

The cache looks up one request per cycle. A hit or a pass-through page is answered on the
client's response port 2 cycles after the cycle its request was taken. ATS responses are
answered one per cycle through a fill port of their own and never take a lookup slot, so a
fill never delays a hit. The lookup slot goes, in this order, to an applied invalidation, a
scrub of stale ways that a generation change is waiting for, a parked miss that has waited 4
cycles, the clients in round robin, a parked miss, and otherwise a scrub. A parked miss is one
that found its function at its share of 8 MSHRs, and it is replayed when the function has room
again. A missed translation is answered on its client's port in a cycle in which that client's
lookup is not in the compare stage, and a client with an answer waiting sits out one lookup so
that the answer can leave. A client lookup therefore waits one cycle for each invalidation,
replay or such answer that goes ahead of it.

Rules settled by model checking
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The translation protocol and the cache pipeline were model-checked with two Murphi models before
the invalidation logic was written (``make model``). The message model has two functions, two
pages, two DMAs and two remaps on one ordered stream, and the pipeline model has one function,
one set of two ways, two pages and two DMAs, cycle by cycle. In the pipeline model a response
is registered and answered in the next cycle on its own fill port, beside whatever the lookup
pipeline issues, as in the design. Both check that no translation is delivered or used after
its invalidation has completed, that invalidations complete in order for each function, and
that every invalidation completes. Each rule below was needed, and the model finds a
counterexample when it is removed.

* A write's epoch count is released when its last beat is taken on the TX port, not when the
  transmit pipeline takes it. Releasing earlier lets an invalidation complete while the write
  still sits behind a TX stall (second review case S2). The counterexample has nine steps.
* Translations are bound to an epoch, and invalidations move their function to a new epoch, in
  one pipeline stage, so every translation is counted in the epoch that was current when it was
  bound. A hit is bound in the compare stage. An ATS response binds all of its waiters when it is
  taken, whether or not it fills the cache, and an invalidation is applied only after every
  response that arrived before it has been taken.
* A lookup must never hit an entry that an invalidation ahead of it in the pipeline has cleared.
  In the model the set is read from RAM two stages before the compare, and the compare needs two
  bypasses, one from the invalidation in the following stage and one from the write of the
  previous cycle, because the RAM returns the old word when it is read and written in the same
  cycle. Without either bypass a stale translation is delivered after the invalidation's epoch
  has moved, and the invalidation completes without waiting for it. The design keeps every
  way's valid bit and every function's cache generation in flops that the compare stage reads
  directly, which gives the same result, and forwards a fill of the previous cycle into the read
  data.
* A range invalidation changes the function's cache generation. A change must wait while the new
  value could equal the generation of an entry still in the cache, and while another change is
  ahead of it in the pipeline, otherwise a wrapped generation makes a stale entry valid again. The
  model shows this with a 1-bit generation. The design uses 4 bits per function and a scrubber
  that clears stale ways in free cycles, and it gives the scrubber priority over lookups while a
  change waits. Its invalidation pick is registered, so a range invalidation checks for room two
  generations ahead (a flush may still change the generation in the cycle the pick is made), and
  a flush of the function waits while the range invalidation is in the pipeline.
* Invalidations complete in the order they arrived for each function.

The models leave out the translation clients' request queues, the MSHR count limit, pseudo-LRU
(a fill takes any free way, else way 0) and function resets.

Completions and interrupts
--------------------------

CQE
~~~

A CQE is 16 bytes written with one MWr of 4 dwords at CQ base + tail x 16.

===== ===================================================================================
Dword Content
===== ===================================================================================
0     DW0 from COMPLETE (0 for commands executed in hardware or aborted)
1     DW1 from COMPLETE (0 for commands executed in hardware or aborted)
2     SQ identifier (host SQID) in bits 31:16, SQ head pointer in bits 15:0
3     Status in bits 31:17, phase tag in bit 16, CID in bits 15:0
===== ===================================================================================

The phase tag starts at 1 when the CQ is created and inverts each time the tail wraps to 0. The
SQ head pointer is the SQ's consumed head when the CQE is built. It never moves backwards
between CQEs of one SQ.

CQ slots are reserved when SQEs are fetched, so a CQE is never written into a full CQ. An SQ
whose CQ has no free slot is not fetched until the host frees slots with the CQ head doorbell,
and this stops only the SQs bound to that CQ.

A completion whose function has no room left in the completion engine waits inside the block on
a queue of its own function and is passed on as soon as the engine frees room for that function,
in the order the completions became ready. It never waits for the tracker's sweep. When one
function's back end sends 64 COMPLETEs back to back, to a CQ with room and with its page
translation resident, every CQE starts on the TX stream within 512 cycles of the cycle in which
its COMPLETE was accepted.

The CQ slot of an Asynchronous Event Request is returned when the command is dispatched and
reserved again when the back end completes it. The completion then waits for a free slot of its
function's own admin CQ, and the wait is kept per function, so a function whose admin CQ is full
never delays another function's event completion, however many event requests it has
outstanding.

MSI-X
~~~~~

Each function has 32 MSI-X vectors. Table entry v is at 4000h + 16v with the message address
low, message address high, message data and vector control (bit 0 is the mask) dwords. Bits 1:0
of the message address and bits 31:1 of vector control read zero. The table resets with every
mask bit set and the other fields zero, and offsets 4200h to 4FFFh read zero. The PBA at 5000h
has one bit per vector, reads in bits 31:0 of its qword, and ignores writes.

After a CQE of a CQ with interrupts enabled, the block sends an MWr of one dword with the
entry's message data to its message address, after the CQE on the TX stream. If the vector's
mask bit or ``fn_msix_mask`` is set, the PBA bit is set instead, and the message is sent and the
PBA bit cleared when both masks are clear again. Nothing is sent while ``fn_msix_en`` is clear,
and a message due then is dropped and sets no PBA bit. The message of a coalesced vector that is
released then waits until ``fn_msix_en`` is set.

Interrupt coalescing
~~~~~~~~~~~~~~~~~~~~

Coalescing is kept per vector, 2,048 vectors in all. The firmware register ``COAL`` gives each
function a count threshold (``COUNT``) and an aggregation time (``TIME``, in ticks of 400 cycles)
for all of its vectors, and bit v of ``COAL_DISABLE`` turns coalescing off for vector v, as the
Coalescing Disable bit of the Interrupt Vector Configuration feature does. Coalescing is also off
for every vector of a function whose ``COUNT`` and ``TIME`` are both zero, and it never applies
to a CQE of an admin CQ. Without coalescing every CQE is followed by its message.

With coalescing on, a vector counts its CQEs and sends one message for all of them. The message
is released when the vector has counted ``COUNT`` CQEs since its last message, or when ``TIME``
has expired, whichever comes first. A ``COUNT`` of zero sets no count limit and a ``TIME`` of zero
sets no time limit. The time starts at the first CQE counted on the vector since its last
message, and expires on the ``TIME``-th tick of a free-running 400-cycle tick counter after it,
which is between (TIME - 1) x 400 + 1 and TIME x 400 cycles after that CQE. A scan visits one
vector per cycle and releases an expired vector when it reaches it, so the message starts on TX
at most 2,112 cycles after the time expires, when TX is not stalled and no other message waits.
Vectors count independently. For example, with ``COUNT`` = 4 and ``TIME`` = 0, six CQEs on
vector 1 and three on vector 2 of one function send one message for vector 1, after its fourth
CQE, and none for vector 2.

``COUNT`` is compared when a CQE is counted and ``TIME`` when the scan visits the vector, each
with the register's value at that moment. A vector that holds counted CQEs when its coalescing
is turned off is released by the scan. A released message meets the masks like any other, so a
masked vector sets its PBA bit and its message is sent when both masks are clear. A function
reset discards the counts of its vectors.

CQE latency
~~~~~~~~~~~

A CQE of a command with no XFER outstanding starts on TX at most 64 cycles after its COMPLETE,
when the CQ page translation is in the cache (or ``fn_ats_en`` is clear for the function) and
the core takes every TX beat. A COMPLETE counts from the cycle it is taken on ``be_rsp``, and a
CQE from the first cycle its sop beat is offered on TX. The same bound holds while other
functions have CQ page translations outstanding, have full CQs or have bus mastering off.

Each function has one CQ page translation in flight at a time, and a good translation serves up
to 32 CQEs of that page. It is released after the last CQE that used it has left the TX port, or
once the function has had no CQE waiting for 16 to 32 cycles. Apart from TX stalls, an
invalidation of a CQ page therefore waits no longer than that for the completion engine.

Arbitration
-----------

Commands are granted in two lanes. Admin SQs have a lane of their own, and I/O SQs are shared
between functions by a deficit round robin behind a global admission window. The arbiter grants
at most one fetch every two cycles. When both lanes have an SQ to serve they take turns, so each
lane gets at least every other grant.

Inside a function
~~~~~~~~~~~~~~~~~

CC.AMS selects round robin over the function's I/O SQs (000b, and any value other than 001b) or
weighted round robin with urgent class (001b). In WRR the urgent class is served first by strict
priority, and the high, medium and low classes share commands by the weights in the firmware
register ``WRR`` (each plus one). In each round a class may take its weight in commands. A grant
may run past what is left of the weight, and the excess is charged to the class's next round, so
over many rounds the classes' commands follow the weights exactly. A new round starts when no
class with SQEs waiting has weight left. The arbitration burst ``ARB.BURST`` limits each grant
to 2^BURST commands, and 7 means no limit. These follow section 3.4.4 of the NVMe specification.
For example, with weights 32, 16 and 8 and every class backlogged, the high class gets 4/7 of the
commands, the medium class 2/7 and the low class 1/7. The admin SQ is never part of this choice,
because it is served in the admin lane.

Deficit round robin
~~~~~~~~~~~~~~~~~~~

Across functions, I/O commands are shared by deficit round robin with quantum Q = ``ARB.WEIGHT``
x ``QSCALE`` (a zero in either is read as 1). A function is picked from a rotating pointer among
those with a positive deficit, and a grant takes at most the smaller of its deficit and 8
commands, charged to the deficit. A round ends when no function that could be granted has
deficit left. Every function then gets its quantum at once:

* A function that has unfetched entries or I/O commands in flight adds Q to its deficit, up to
  2 x Q. A negative deficit (a debt) is kept and repaid in this way. A function that could be
  granted at that moment may reach Q + 8 where that is more, because its deficit is positive
  then only when the unused budget of an earlier grant came back after the round ended.
* A function with neither loses a positive deficit, and a debt is reduced by Q but kept down to
  at most one quantum, so its deficit ends between -Q and 0.

A function that is held back by its buckets, its command slots or the cap below keeps its
deficit, and it does not hold up the next round.

An IOPS bucket and a bandwidth bucket per function (``IOPS`` and ``BW``) cap each function's
rate. Each function's buckets are refilled once every NUM_FUNC cycles by RATE / 256 commands
(IOPS) or RATE / 256 64-byte lines (BW), up to BURST whole commands or lines. A rate of 0 keeps
the bucket full, so the function is unlimited. A grant debits the IOPS bucket by its commands,
and every data TLP (an MWr of controller-to-host data or an MRd for host-to-controller data)
debits the bandwidth bucket by its length rounded up to whole 64-byte lines. A function with a
negative bucket gets no I/O grant.

Admission window
~~~~~~~~~~~~~~~~

The weights decide the shares only where commands wait, so the arbiter keeps the backlog in
front of itself. It counts the I/O commands of all functions that have been granted and not
yet freed, and compares the count with the window W in the firmware register
``ADMIT_WINDOW``. A command leaves the count when its tag is freed (after its CQE, or when it is
aborted), when its fetch is discarded, and, for the part of a grant's budget that was not used,
when the grant is resolved. An I/O grant other than an express grant is made only while the count
is below W, and it may still take up to the smaller of the function's deficit and 8 commands, so
these grants take the count to at most W + 7. While the window is full, every place that frees
goes to the deficit pick, and the order in which commands reach the back end is the deficit
order, whatever is slower downstream (the link, the DMA engine or the back end).

W resets to 512. A 4 KiB read holds its place for about 900 cycles when nothing waits (an SQE
fetch over a 400-cycle host round trip, the back end, the data and the CQE), and the link moves
one such read every 104 cycles, so about 9 places keep the link busy and 512 leave a wide margin
for the 3.0 million commands per second target and for 128 KiB reads at 90% of the link. The
same 512 places hold each function to about 8 commands when all 64 are backlogged, which keeps
the queues behind the arbiter short for a queue-depth-1 function. A value of 0 turns the window
and the cap off.

Express grants
~~~~~~~~~~~~~~

A function with no I/O command in flight (none granted and not freed) may pass a full window with
one command, every time this holds, provided that none of its I/O SQs has waited for a grant since
its last I/O grant. An SQ waits for a grant while it has unfetched entries and its CQ has a free
slot. The SQs are taken to have stopped waiting once no I/O SQ of the function has waited and no
I/O grant of the function has been in the arbiter's pipeline for 16 cycles in a row, because an SQ
is off its list for a few cycles while its grant resolves. This keeps express grants for functions
that wait on their own commands. A backlogged function that the cap or the window holds back also
comes down to no command in flight, again and again, and without the condition it would take one
express grant each time whatever its weight. It is served by the deficit alone. A function that
meets the condition takes its next command by an express grant even when it has deficit left and
the window has room, because a normal grant would put its COMMAND behind every command waiting at a
slow back end. The express grant carries one command, is charged to the function's deficit even
when that is zero or negative, and is counted in the window like any other. The COMMAND of an
express grant is sent to the back end ahead of commands already waiting for the back-end port.
Its SQE goes from the fetch engine to the tracker on a stream of its own, straight into the
tracker's express lane, so it never waits behind SQEs that the tracker holds back while the
back-end port is busy. Because a function with a command in flight gets no express grant, the count exceeds W + 7 by at
most one command per function.

For example, a queue-depth-1 function beside 63 backlogged functions takes every command by an
express grant, so its wait does not depend on the window. Its deficit goes down by one for each
command and is brought back to -Q at the next round, when it has nothing waiting. A guest that
rings its doorbell each time its last command completes takes one express grant each time, and
the rest of its commands by the deficit, so over time it is charged for all of them.

Per-function cap
~~~~~~~~~~~~~~~~

No function may fill the window alone. Let occupancy be the function's I/O commands counted in
the window, and S the sum of the weights (``ARB.WEIGHT``, zero read as 1) of all functions that
have unfetched entries in their I/O SQs or I/O commands in flight. A function gets an I/O grant
other than an express grant only while

  occupancy x S <= W x weight + Q x S

that is, while it holds at most its weighted share of W among those functions plus one quantum.
A capped function is skipped and keeps its deficit. For example, with W = 512, QSCALE = 1 and 64
functions of weights 1 to 8 (S = 288), a weight-1 function is granted only while it holds at
most 2 commands and a weight-8 function while it holds at most 22. The cap is not applied
while W is 0.

Resets and the window
~~~~~~~~~~~~~~~~~~~~~

A function's places in the window are returned when a function reset begins (FLR, VF disable,
CC.EN cleared or abrupt shutdown), when a Delete I/O SQ of the function is taken, or when its
CSTS.CFS is set. Its occupancy then drops to zero and the count drops by the same amount, so its
commands that are still being aborted no longer hold other functions back. Those commands keep
their tracker entries until the sweep frees them, and their release does not change the count a
second time. On a deletion every command of the function is returned in this way, not only those
of the deleted SQ, and the function's new grants count from zero.

Admin lane and command slots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 4,096 command slots are split by function and use. Each function has 32 slots reserved for
its I/O commands and 8 slots for its admin commands, and I/O commands may also use up to
``SHARED_CAP`` slots of the shared pool of NUM_TAG - 40 x NUM_FUNC slots (1,536 at the default
sizes). I/O commands take reserved slots first. The shared caps are a firmware limit on top of the
window, and the sum of the caps may exceed the pool.

Admin SQs are served round robin across functions in their own lane. An admin grant carries one
command and needs only a free admin slot of its function (and, as for every SQ, a free slot of
its CQ). The lane is outside the weights, the deficit, the buckets, the window, the cap and
``SHARED_CAP``, and admin commands never take I/O slots. A function's ninth admin command waits
until one of its admin commands completes. Firmware keeps at most 4 Asynchronous Event Requests
outstanding per function and advertises AERL = 3 in Identify Controller to match, so at least 4
admin slots stay free for other admin commands.

An admin command at the head of its admin SQ, whose function has a free admin slot and whose
admin CQ has a free slot, is granted within 2 x NUM_FUNC grants of the arbiter after its doorbell event reaches the arbiter,
whatever the I/O load, the window and other functions' admin commands. At the default sizes, and
while the fetch engine takes grants, that is within 272 cycles of the doorbell write being taken
on RX (16 cycles until the arbiter can pick the SQ, then at most 64 admin grants at one every 4
cycles). A Delete I/O SQ posted by every function while other functions hold the shared pool
and the window is therefore fetched within that bound and completes after its SQ's commands are
aborted.

Doorbell writes to one queue that arrive while an earlier one still waits in the arbiter are
merged, and only the last value is checked against the fetch head. The arbiter takes a doorbell
event from the register target in every cycle but one: in the cycle after it takes a queue init
it takes none, because it uses that cycle to drop the doorbell still waiting for that queue.

Share bound
~~~~~~~~~~~

The deficit round robin bounds how far two functions can drift apart. Take functions i and j
with quanta Q_i and Q_j that are backlogged from reset, are never held back by their buckets,
command slots, the window or the cap, and always have a command in flight after their first
grant, and let S_i and S_j be the commands granted to them since reset. Then S_i x Q_j - S_j x
Q_i never exceeds Q_i x Q_j + 7 x Q_i + 8 x Q_j and never falls below -(Q_i x Q_j + 8 x Q_i + 7 x
Q_j), where 8 is the largest grant. With quanta 1 and 3, for example, 3 x S_i - S_j stays between
-32 and 34.

Function resets
---------------

FLR, VF disable, CC.EN cleared and abrupt shutdown all run the same sequence for the function
concerned, and no other function sees any effect.

1. New doorbells of the function are dropped and no new commands are fetched.
2. ABORT is sent to the back end for the function.
3. In-flight work of the function is discarded: fetched SQEs, transfers (stopped at the next TLP
   boundary and answered with Command Abort Requested), CQEs and MSI-X messages not yet sent.
   Completions for its reads that arrive later are dropped.
4. After ABORT_ACK, and once nothing of the function remains in the block, its queues are
   deleted (the admin pair included) and its translations are discarded. An FLR or VF disable
   also clears CC, AQA, ASQ, ACQ, the MSI-X table and the PBA.
5. The reset finishes. For FLR and VF disable ``fn_flr_done`` pulses. For CC.EN cleared CSTS.RDY
   goes to 0. For an abrupt shutdown CSTS.SHST becomes 10b.

During a reset caused by CC.EN cleared, CSTS.RDY stays 1 until the reset finishes, and then CSTS
reads zero. A write of CC.EN = 1 that arrives before the reset has finished takes effect when it
finishes. An FLR or VF disable that arrives during another reset of the function joins it and
finishes as an FLR, and it drops a held CC.EN = 1.

A CC.EN = 1 write taken on RX before an FLR or VF disable starts is cancelled by it, however
few cycles lie between the two. This includes a write taken just before ``fn_flr_req`` that
reaches the lifecycle logic only after the reset has begun. The function ends the reset
disabled with CSTS reading zero, and its EV_RESET_DONE has only the FLR or VF disable bit set.

Any other CC write whose last beat is taken on RX no later than the cycle in which ``fn_flr_req``
pulses, or in which ``fn_vf_en`` is first low, acts before that FLR or VF disable, and a later one
is dropped. A CC.EN = 0 or an abrupt shutdown written just ahead of an FLR therefore joins it, with
one ABORT, an EV_RESET_DONE that names both causes (03h or 0Ah) and CSTS and CC reading zero
afterwards. A normal shutdown that an FLR or VF disable overtakes ends with that reset, and its
EV_RESET_DONE names only the FLR or VF disable.

Every function reset (FLR, VF disable, CC.EN cleared and abrupt shutdown) finishes within 20,000
cycles of the ABORT_ACK that answers its ABORT. Most of that time is the tracker's sweep, which
frees the aborted commands. The sweep visits the 4,096 tags in order and passes a tag to the
tracker's entry pipeline when its function or SQ is being aborted, when its command may have timed
out, and at the last tag of each lap. A visit that loses a cycle to another message wins the
next cycle, so a lap takes at most 8,192 cycles, plus the cycles in which the completion engine
frees a tag or the tracker's CQE or slot queue is full while a visit waits. A reset needs the rest
of the lap in which its ABORT_ACK arrives and one more lap in which none of its commands still has
a transfer outstanding.

An abrupt shutdown (CC.SHN = 10b) runs the sequence and then sets CSTS.SHST to 10b, with CC.EN
still set and CSTS.RDY left at 1. The host clears CC.EN afterwards, which runs the sequence
again and clears CSTS. CC.SHN = 11b is taken as a normal shutdown, and a shutdown of a function
whose CSTS.CFS is set runs as an abrupt one.

Two resets of one function can meet. The outcomes are these:

- CC.SHN = 10b written while a normal shutdown is under way starts an abrupt shutdown, which
  replaces the normal one and raises no EV_SHUTDOWN. An EV_SHUTDOWN that the normal one has
  already raised is not withdrawn.
- CC.EN cleared while an abrupt shutdown runs joins it, and one EV_RESET_DONE with bits 0 and 3
  set (09h) ends both.
- An abrupt shutdown of a function whose CSTS.CFS is set leaves CFS set.
- CC.EN cleared before CSTS.RDY was set runs the sequence too. CSTS reads zero before and after,
  so its end is seen only through EV_RESET_DONE.

Normal shutdown
~~~~~~~~~~~~~~~

A write of CC.SHN = 01b (or 11b) with CC.EN set stops fetching new commands and sets CSTS.SHST to 01b.
A CSTS read whose TLP reaches the RX stream two or more cycles after the last beat of that CC
write returns SHST = 01b, and so does one after a CC.SHN = 10b write. A read in the cycle right
after that beat can still return the old value, because the write reaches the lifecycle unit
through one register.
When every command of the function has completed, the block raises ``EV_SHUTDOWN`` for firmware,
and CSTS.SHST becomes 10b when firmware writes the function number to ``SHN_ACK`` after it has
taken the event. A command whose doorbell came shortly before the CC write may still be fetched,
and it then completes before ``EV_SHUTDOWN``. A command that is not fetched stays in its SQ.

Controller fatal status
~~~~~~~~~~~~~~~~~~~~~~~

CSTS.CFS is set when ``fn_bme`` is cleared while the function is enabled, when an SQ fetch or
CQE write fails (translation failure or a completion error or timeout), or when an enable check
fails. The function then fetches no more commands, and its transfers end at the next TLP
boundary with Data Transfer Error. An XFER of the function that is still queued in the DMA engine
is answered with that status, without a transfer context, when the transfer order reaches it, and
it is charged its length as if it had moved data. The function's CQEs and MSI-X messages are held
inside the block until the host resets the function, which discards them. ``EV_FATAL`` is raised
for firmware.

A function counts as enabled from the cycle in which the sop beat of its CC.EN = 1 write is taken
on RX, so a fall of ``fn_bme`` after that cycle and before the admin queues are set up is fatal
too. It is reported when the setup finishes, and CSTS then reads RDY and CFS both set. A
``fn_bme`` that is already low when the write is taken is not a fall.

Status codes
------------

The block writes these status values itself, as bits 31:17 of CQE dword 3 ({DNR, M, CRD, SCT,
SC}).

====================================== ======= =============================================
Status                                 Value   When
====================================== ======= =============================================
Successful Completion                  0000h   Hardware admin command succeeded
Data Transfer Error                    0004h   Transfer failed (CQE of the command)
Command Abort Requested                0007h   XFER_DONE of an aborted transfer
Command Aborted due to SQ Deletion     0008h   Commands of a deleted SQ
Invalid Field in Command               4002h   Create checks
Invalid PRP Offset                     4013h   PRP alignment rules
Completion Queue Invalid               4100h   Create I/O SQ with a bad CQID
Invalid Queue Identifier               4101h   Create or Delete with a bad QID
Invalid Queue Size                     4102h   Create with a bad QSIZE
Invalid Interrupt Vector               4108h   Create I/O CQ with a bad IV
Invalid Queue Deletion                 410Ch   Delete I/O CQ with SQs bound
====================================== ======= =============================================

Firmware registers (APB)
------------------------

APB accesses complete without wait states. An access to an unmapped or misaligned address, or to
the registers of a function number of NUM_FUNC or more, completes with PSLVERR and reads zero.
Writes to read-only registers are ignored without an error. All registers are 32 bits.

Global registers
~~~~~~~~~~~~~~~~

====== ================== ====== =================================================== ============
Offset Name               Access Fields                                              Reset
====== ================== ====== =================================================== ============
0000h  ID                 RO     424E_5600h                                          424E_5600h
0004h  QSCALE             RW     [7:0] deficit quantum scale                         1
0008h  CAP_MQES           RW     [15:0] CAP.MQES                                     FFFFh
000Ch  CAP_MISC           RW     [11:8] CAP.MPSMAX, [7:0] CAP.TO                     0428h
0010h  READ_TIMEOUT       RW     [23:0] read completion timeout, cycles              100,000
0014h  QUARANTINE_TIMEOUT RW     [23:0] quarantine time, cycles                      1,000,000
0018h  TIMEOUT_UNIT       RW     [9:0] command timeout unit, cycles                  1,000
0020h  EVQ_STATUS         RO     [15:0] events queued                                0
0024h  EVQ_POP            RO     [31] valid, [21:16] function, [3:0] code.           0
                                 A read removes the entry. The read takes the queue
                                 as it stands in its setup phase, and a read that
                                 finds it empty removes nothing.
0028h  EVQ_INFO           RO     Info of the entry last removed                      0
002Ch  IRQ_EN             RW     [0] enables ``fw_irq``                              0
0030h  RX_DROP_COUNT      RO     Dropped RX TLPs, saturating                         0
0034h  SHN_ACK            WO     [5:0] function whose shutdown firmware acknowledges
0038h  ADMIT_WINDOW       RW     [12:0] admission window W in I/O commands, 0 is off 0200h (512)
====== ================== ====== =================================================== ============

Per-function registers
~~~~~~~~~~~~~~~~~~~~~~

The registers of function f are at 1000h + 40h x f.

====== ============ ====== ========================================================= =============
Offset Name         Access Fields                                                    Reset
====== ============ ====== ========================================================= =============
00h    POOL         RW     [26:16] COUNT, [9:0] BASE. Writes are ignored unless the  16f, 16
                           function is disabled.
04h    ARB          RW     [18:16] BURST, [3:0] WEIGHT                               7, 1
08h    WRR          RW     [23:16] low, [15:8] medium, [7:0] high weight             0
0Ch    SHARED_CAP   RW     [11:0] shared tracker slots                               32
10h    IOPS         RW     [31:16] burst, [15:0] rate, 1/256 command per refill   0
14h    BW           RW     [31:16] burst, [15:0] rate, 1/256 line per refill      0
18h    CACHE        RW     [10:8] LOG2 of the set count, [6:0] BASE set              1, 2f
1Ch    XCTX_LIMIT   RW     [4:0] transfer contexts the function may hold             4
20h    CMD_TIMEOUT  RW     [15:0] command timeout in units, 0 is off                 0
24h    COAL         RW     [31:16] time in units of 400 cycles, [7:0] count          0
28h    BADDB_VALUE  RO     [31:16] host queue ID, [15:0] value of the first invalid  0
                           doorbell
2Ch    BADDB_STATUS RW     [8] overflow (write 1 to clear), [3:2] reason, [1] CQ     0
                           head, [0] sticky (write 1 to clear). Reason 0 is a queue
                           that does not exist, 1 a value not below the entry count,
                           and 2 an SQ tail behind the fetch head or a CQ head past
                           the reserved slots.
30h    COAL_DISABLE RW     [31:0] bit v turns interrupt coalescing off for vector v  0
====== ============ ====== ========================================================= =============

The reset values of POOL, SHARED_CAP and CACHE are shown for the default sizes. In general POOL
resets to BASE = f x NUM_POOL / NUM_FUNC and COUNT = NUM_POOL / NUM_FUNC, SHARED_CAP to
(NUM_TAG - 32 x NUM_FUNC) / NUM_FUNC, and CACHE to LOG2 = 1 and BASE = 2f.

Event queue
~~~~~~~~~~~

Firmware events wait in a queue of 128 entries, of which each function has one reserved and the
rest are shared. An event that finds neither its function's reserved entry nor a shared entry
free is dropped and sets the function's overflow flag (``BADDB_STATUS`` bit 8), so one function
cannot keep another's events out and no source ever waits. When the register target and the
arbiter report an invalid doorbell of one function in the same cycle, the register target's
report is the one recorded. ``fw_irq`` is high while ``IRQ_EN`` is set and the queue is not empty.

====== ================= ==================================================================
Code   Event             Info
====== ================= ==================================================================
1      EV_BAD_DOORBELL   Reason in [1:0]. The value is in BADDB_VALUE.
2      EV_TIMEOUT        Tag of the command that exceeded CMD_TIMEOUT
3      EV_SHUTDOWN       Every command of the function has completed after CC.SHN = 01b
4      EV_FATAL          CSTS.CFS was set
5      EV_RESET_DONE     A function reset finished. Info is its cause.
====== ================= ==================================================================

The info of EV_RESET_DONE and EV_FATAL has one bit set for each cause that joined the reset: bit
0 CC.EN cleared, 1 FLR, 2 VF disable, 3 abrupt shutdown, 4 enable check, 5 bus master cleared, 6
SQ fetch error, 7 CQE write error and 8 admin queue setup failed. EV_RESET_DONE carries only the
causes of the reset itself. The cause of an earlier CSTS.CFS is given in its EV_FATAL. Hardware
admin commands and Asynchronous Event Requests are never timed out.

Where requests meet
-------------------

Doorbell and fetch
  A tail doorbell and the end of a fetch of the same SQ may arrive in the same cycle. Both are
  applied, and the SQ is fetched again if entries remain. No entry is fetched twice or left
  behind.

Completion and CQ head
  A completion and a CQ head doorbell for the same CQ may arrive in the same cycle. The order is
  free, because the completion's slot was reserved when its SQE was fetched. The CQE is never
  written into a full CQ.

Two completions to one CQ
  They take consecutive tail slots in the order the completion engine takes them. Which one comes
  first is free. With ATS enabled, the CQE write of a later slot may leave before that of an
  earlier slot whose CQ page translation took longer, and each lands in its own slot with its
  own phase.

Invalidation and DMA
  A DMA that received its translation before the invalidation arrived may still run and is
  waited for. The invalidation completion follows it as given under `Invalidation rule`_. A
  translation request that is answered after the invalidation uses the new mapping.

FLR and completions
  Read completions, XFER, COMPLETE and CQEs of a function that is being reset are discarded.
  Other functions' traffic in flight at the same time is unaffected.

Delete of an SQ and its doorbell
  A tail doorbell that arrives after the Delete I/O SQ command was taken is dropped as a write to
  a queue that does not exist. A doorbell that is still waiting in the arbiter when its queue is
  created or deleted is dropped.

Two functions' requests for one shared pool
  Shared pools (command slots, transfer contexts, read tags, cache MSHRs) are granted in any
  order, subject to each function's reserved share and cap.

Memories
--------

Every array below has one read port and one write port, both used only by the unit that owns
it, so each array takes at most one read and one write per cycle. Most are a ``bnv_ram_1r1w``.
The tracker's entry array is a ``bnv_ram_1r1w_mask``, whose write mask lets the state and the
command fields of one tag be written apart. Arrays of narrow entries marked as lanes keep 16
entries in one word of a ``bnv_ram_1r1w_lane``, and a write changes only its own entry through
the mask. A 4,096 x 12 array then takes 6 register-file macros instead of 32. Reads
return data one cycle after the address, and a read of a word written in the same cycle returns
the old word, so every owner that reads and later writes its own array forwards its in-flight
writes. Sizes are at the default parameters. Arrays above 4,096 bits are built from ASAP7
register-file macros in synthesis. Sweeps and clears use only cycles that the owner's main
pipeline leaves free.

=========== ================== =============== =============================================
Owner       Array              Words x bits    Content
=========== ================== =============== =============================================
regs        SQ and CQ sizes    2 x 1,088 x 17  Size-and-valid copy per queue
qctx        SQ and CQ config   1,088 x 115,    Queue configuration
                               1,088 x 119
arb         SQ pointers        1,088 x 39      Tail copy, fetch head, listed flag and SQEs
                                               granted
arb         SQEs fetched       2 x 1,088 x 6   SQEs whose fetch is done per SQ, one copy for
                                               the pipeline and one for fetch done, in lanes
arb         SQEs granted       1,088 x 6       Copy of the granted count for fetch done, in
                                               lanes
arb         SQ config          1,088 x 59      Size, class, CQ, function
arb         CQ record          1,088 x 87      Head copy, granted and consumed counts
arb         List links         1,088 x 22      Next pointer of the ready and parked lists
arb         Doorbell store     2 x 1,088 x 23, Latest waiting SQ tail and CQ head per queue
                               2 x 1,088 x 11  with a live flag, and the queues waiting
fetch       SQ base            1,088 x 52      SQ page
fetch       SQ last slot       1,088 x 6       Youngest fetch slot per SQ
fetch       SQHD               1,088 x 16      Consumed head per SQ
fetch       Issue and info     2 x 64 x 59     Per-slot fetch state
fetch       SQE buffer         512 x 512       Reassembly, 8 lines per slot
track       Entry              4,096 x 318     Dynamic state (104 bits), command fields and
                                               PRP pointers (214 bits) per tag
track       Free list          4,096 x 12      Free tags, in lanes
track       Sweep              4,096 x 34      Function, SQ and time stamp per tag, in lanes
track       Wait lists         4,096 x 12      Per-function list links by tag, in lanes
prp         Cursor             4,096 x 173     PRP walk position per tag
prp         List prefetch      8 x 256 x 64    List entries per transfer context
dma         Queued XFERs       4,096 x 275,    Per-function XFER lists
                               4,096 x 12
dma         Read ring          2 x 64 x 512    Buffer data on its way to TX
dma         Completion buffer  16 x 512 x 32   32 KiB of host read data in 64-byte lines
dma         Read tag fields    160 x 77,       One copy per reader of the host read tags
                               160 x 103,      (completion, AXI writer, timeout sweep,
                               160 x 35,       block return)
                               160 x 52
dma         Received bytes     160 x 13        Bytes received per host read tag
atc         Ways               8 x 128 x 116   One word per set and way. The valid bits and
                                               the pseudo-LRU state are flops.
atc         Parked misses      256 x 52        Page per parked request
cpl         CQ context         1,088 x 81      Base, size, vector, function
cpl         CQ pointers        1,088 x 17      Tail and phase
cpl         Held CQEs          4,096 x 12      Per-function list links by tag, in lanes
cpl         CQE rings          512 x 216       Eight built CQEs per function
cpl         CQ page            2 x 64 x 52     Untranslated and translated page per function
cpl         MSI-X table        2,048 x 128     32 vectors per function
cpl         Coalescing count   256 x 64        CQEs counted per vector, 8 vectors a word
cpl         Coalescing start   2,048 x 17      Tick of the first counted CQE per vector
fw_regs     Event queue        128 x 42        Firmware events
life        Admin parameters   64 x 152        AQA, ASQ, ACQ held for a pending enable
=========== ================== =============== =============================================

Measurement of the targets
--------------------------


Latency is counted from the sop beat of the doorbell MWr on RX to the cycle in which the COMMAND
for that command is taken on ``be_cmd``. The host model's time for the SQE read, from the cycle
its MRd leaves TX to the cycle its last completion beat arrives on RX, is subtracted, and the raw
figure is reported beside the result. The idle case runs with the SQ page already translated.

Fair share is measured over every window of 16,384 commands at the back-end command port in two
regimes. In the arbiter-bound regime commands carry no data and the back end completes them at
once. In the link-bound regime every command is a 4 KiB read and the tracker is full.
