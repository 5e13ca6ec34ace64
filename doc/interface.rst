=======================================
Heuchera-NVMe Interface Specification
=======================================

1. Design
=========

Heuchera-NVMe is the NVMe controller front end of a PCIe Gen5 x4 SSD with
SR-IOV. Function 0 is the physical function and the primary controller.
Function n, for n from 1 to NUM_VF, is virtual function n and secondary
controller n, and its controller identifier is n. Every I/O command is
handled in hardware from the doorbell write to the interrupt. Admin commands
are fetched by the same path and handed to firmware through a mailbox, and
firmware completes them through the APB register block.

The block runs on one clock (``clk_i``) with one asynchronous active-low
reset (``rst_ni``). Every signal in this document is sampled on the rising
edge of ``clk_i``. All handshakes are valid/ready, and a transfer takes place
in a cycle in which both are high. A sender holds valid and the payload
stable until the transfer.

The block implements the controller registers, queues and commands of the NVM
Express Base Specification, revision 1.3, with the resource model of its
Virtualization Enhancements section. This document gives what is seen at the
ports and registers. Where it is silent, the NVM Express Base Specification
applies.

1.1 Builds
----------

Two builds are made from one RTL by the parameters of ``hn_nvme_fe``. The
table below gives both.

.. list-table:: Build parameters
   :header-rows: 1
   :widths: 22 12 12 54

   * - Parameter
     - Large
     - Small
     - Meaning
   * - ``NUM_VF``
     - 63
     - 15
     - Virtual functions. ``NUM_FUNC`` = ``NUM_VF`` + 1.
   * - ``VQ_FLEX``
     - 512
     - 128
     - Flexible VQ resources.
   * - ``VI_FLEX``
     - 512
     - 128
     - Flexible VI resources.
   * - ``NUM_TAGS``
     - 1024
     - 256
     - Commands in flight.
   * - VQ and VI slots
     - 514
     - 130
     - Two private resources of the primary plus the flexible pool.

The fixed limits below hold in both builds.

.. list-table:: Fixed limits
   :header-rows: 1
   :widths: 40 15 45

   * - Limit
     - Value
     - Note
   * - Private VQ and VI resources of the primary
     - 2 each
     - Slots 0 and 1, the primary's queues 0 and 1 and vectors 0 and 1
   * - Flexible resources one secondary can hold
     - 64 per type
     - VQFRSM and VIFRSM
   * - Queue entries (CAP.MQES + 1)
     - 4096
     -
   * - Memory page size
     - 4 KiB
     - CAP.MPSMIN = CAP.MPSMAX = 0
   * - Largest transfer of one command
     - 2 MiB
     -
   * - SQEs in one fetch
     - 8
     -
   * - Fetches outstanding
     - 16
     -
   * - Data reads outstanding
     - 32 of 512 bytes
     -
   * - Admin tags reserved per function
     - 2
     - Section 7.3
   * - Mailbox entries
     - 32
     -
   * - Event FIFO entries
     - 64
     -

2. Ports
========

The port list of ``hn_nvme_fe`` is the same in both builds except the
per-function vectors, which are ``NUM_FUNC`` bits wide (64 large, 16 small).
Widths below are named by the constants of ``hn_pkg``, whose values are given
once in the first table.

.. list-table:: Width constants
   :header-rows: 1
   :widths: 25 10 65

   * - Constant
     - Value
     - Use
   * - ``S_ID_W``
     - 8
     - Host slave ID
   * - ``S_ADDR_W``
     - 16
     - Host slave address, the offset within a BAR
   * - ``S_USER_W``
     - 7
     - Host slave user, {bar_sel, func}
   * - ``M_ID_W``
     - 7
     - Host master ID
   * - ``M_USER_W``
     - 6
     - Host master user, the function
   * - ``HADDR_W``
     - 64
     - Host address
   * - ``DATA_W``
     - 256
     - AXI and buffer data
   * - ``STRB_W``
     - 32
     - Write strobes
   * - ``APB_ADDR_W``
     - 16
     - APB address
   * - ``APB_DATA_W``
     - 32
     - APB data

2.1 Clock, reset and test
-------------------------

The global signals are listed below.

.. list-table:: Global signals
   :header-rows: 1
   :widths: 25 10 10 55

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 384 MHz in the ASAP7 reference flow
   * - ``rst_ni``
     - in
     - 1
     - Block reset, asynchronous assertion, active low. The deassertion must
       be synchronous to ``clk_i``.
   * - ``test_en_i``
     - in
     - 1
     - Forces every clock gate open for scan. Tie to 0 in functional use.

2.2 Host slave
--------------

The host slave is an AXI4 slave that carries the PCIe controller's BAR
accesses. Its ports are listed below. ``AxUSER`` bit 6 is ``bar_sel`` (0 for
the register BAR, which is BAR0/1 or VF BAR0/1, and 1 for the MSI-X BAR,
which is BAR4/5 or VF BAR2/3), and bits 5:0 are the function number. The
address is the byte offset within the BAR.

.. list-table:: Host slave ports
   :header-rows: 1
   :widths: 25 8 18 49

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axi_awid_i``
     - in
     - ``S_ID_W``
     - Write ID
   * - ``s_axi_awaddr_i``
     - in
     - ``S_ADDR_W``
     - Write offset within the BAR
   * - ``s_axi_awlen_i``
     - in
     - 8
     - Beats minus one
   * - ``s_axi_awsize_i``
     - in
     - 3
     - Bytes per beat, log2
   * - ``s_axi_awburst_i``
     - in
     - 2
     - Burst type
   * - ``s_axi_awuser_i``
     - in
     - ``S_USER_W``
     - {bar_sel, func}
   * - ``s_axi_awvalid_i``, ``s_axi_awready_o``
     - in, out
     - 1
     - Write address handshake
   * - ``s_axi_wdata_i``
     - in
     - ``DATA_W``
     - Write data, byte k of the bus on bits 8k+7:8k
   * - ``s_axi_wstrb_i``
     - in
     - ``STRB_W``
     - Write strobes
   * - ``s_axi_wlast_i``
     - in
     - 1
     - Last beat
   * - ``s_axi_wvalid_i``, ``s_axi_wready_o``
     - in, out
     - 1
     - Write data handshake
   * - ``s_axi_bid_o``
     - out
     - ``S_ID_W``
     - Write response ID
   * - ``s_axi_bresp_o``
     - out
     - 2
     - Always OKAY
   * - ``s_axi_bvalid_o``, ``s_axi_bready_i``
     - out, in
     - 1
     - Write response handshake
   * - ``s_axi_arid_i``
     - in
     - ``S_ID_W``
     - Read ID
   * - ``s_axi_araddr_i``
     - in
     - ``S_ADDR_W``
     - Read offset within the BAR
   * - ``s_axi_arlen_i``
     - in
     - 8
     - Beats minus one
   * - ``s_axi_arsize_i``
     - in
     - 3
     - Bytes per beat, log2
   * - ``s_axi_arburst_i``
     - in
     - 2
     - Burst type
   * - ``s_axi_aruser_i``
     - in
     - ``S_USER_W``
     - {bar_sel, func}
   * - ``s_axi_arvalid_i``, ``s_axi_arready_o``
     - in, out
     - 1
     - Read address handshake
   * - ``s_axi_rid_o``
     - out
     - ``S_ID_W``
     - Read data ID
   * - ``s_axi_rdata_o``
     - out
     - ``DATA_W``
     - Read data
   * - ``s_axi_rresp_o``
     - out
     - 2
     - Always OKAY
   * - ``s_axi_rlast_o``
     - out
     - 1
     - Last beat
   * - ``s_axi_rvalid_o``, ``s_axi_rready_i``
     - out, in
     - 1
     - Read data handshake

2.3 Host master
---------------

The host master is an AXI4 master that carries every access of the block to
host memory: SQE fetches, PRP list reads, data reads and writes, and CQE
writes. Its ports are listed below. ``AxUSER`` is the function on whose
behalf the access is made.

.. list-table:: Host master ports
   :header-rows: 1
   :widths: 25 8 18 49

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axi_awid_o``
     - out
     - ``M_ID_W``
     - Write ID (section 5.1)
   * - ``m_axi_awaddr_o``
     - out
     - ``HADDR_W``
     - Host address
   * - ``m_axi_awlen_o``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``m_axi_awsize_o``
     - out
     - 3
     - Always 5 (32 bytes)
   * - ``m_axi_awburst_o``
     - out
     - 2
     - Always INCR
   * - ``m_axi_awuser_o``
     - out
     - ``M_USER_W``
     - Function
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - out, in
     - 1
     - Write address handshake
   * - ``m_axi_wdata_o``
     - out
     - ``DATA_W``
     - Write data
   * - ``m_axi_wstrb_o``
     - out
     - ``STRB_W``
     - Write strobes
   * - ``m_axi_wlast_o``
     - out
     - 1
     - Last beat
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - out, in
     - 1
     - Write data handshake
   * - ``m_axi_bid_i``
     - in
     - ``M_ID_W``
     - Write response ID
   * - ``m_axi_bresp_i``
     - in
     - 2
     - OKAY, or SLVERR or DECERR for a host memory error
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - in, out
     - 1
     - Write response handshake
   * - ``m_axi_arid_o``
     - out
     - ``M_ID_W``
     - Read ID (section 5.1)
   * - ``m_axi_araddr_o``
     - out
     - ``HADDR_W``
     - Host address
   * - ``m_axi_arlen_o``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``m_axi_arsize_o``
     - out
     - 3
     - Always 5 (32 bytes)
   * - ``m_axi_arburst_o``
     - out
     - 2
     - Always INCR
   * - ``m_axi_aruser_o``
     - out
     - ``M_USER_W``
     - Function
   * - ``m_axi_arvalid_o``, ``m_axi_arready_i``
     - out, in
     - 1
     - Read address handshake
   * - ``m_axi_rid_i``
     - in
     - ``M_ID_W``
     - Read data ID
   * - ``m_axi_rdata_i``
     - in
     - ``DATA_W``
     - Read data
   * - ``m_axi_rresp_i``
     - in
     - 2
     - OKAY, or SLVERR or DECERR for a host memory error
   * - ``m_axi_rlast_i``
     - in
     - 1
     - Last beat
   * - ``m_axi_rvalid_i``, ``m_axi_rready_o``
     - in, out
     - 1
     - Read data handshake

2.4 MSI-X, configuration state and FLR
--------------------------------------

The ports toward the PCIe controller's interrupt and configuration logic are
listed below.

.. list-table:: MSI-X and function ports
   :header-rows: 1
   :widths: 25 8 14 53

   * - Port
     - Dir
     - Width
     - Description
   * - ``msix_valid_o``, ``msix_ready_i``
     - out, in
     - 1
     - One MSI-X message. The ready must not wait for a B handshake of the
       host master (section 5.1).
   * - ``msix_func_o``
     - out
     - 6
     - Function that sends the message
   * - ``msix_addr_o``
     - out
     - 64
     - Message address from the table entry
   * - ``msix_data_o``
     - out
     - 32
     - Message data from the table entry
   * - ``cfg_msix_enable_i``
     - in
     - ``NUM_FUNC``
     - MSI-X Enable of each function, a level
   * - ``cfg_msix_fmask_i``
     - in
     - ``NUM_FUNC``
     - MSI-X Function Mask of each function, a level
   * - ``flr_i``
     - in
     - ``NUM_FUNC``
     - One-cycle strobe that starts an FLR of the function
   * - ``flr_done_o``
     - out
     - ``NUM_FUNC``
     - One-cycle strobe when that FLR has finished

2.5 Back end
------------

The back-end channels are listed below. Their rules are in section 8.

.. list-table:: Back-end ports
   :header-rows: 1
   :widths: 30 8 16 46

   * - Port
     - Dir
     - Type
     - Description
   * - ``be_cmd_o``
     - out
     - ``be_cmd_t``
     - I/O command
   * - ``be_cmd_valid_o``, ``be_cmd_ready_i``
     - out, in
     - 1
     - Command handshake
   * - ``be_xfer_i``
     - in
     - ``be_xfer_t``
     - Transfer request for one chunk
   * - ``be_xfer_valid_i``, ``be_xfer_ready_o``
     - in, out
     - 1
     - Transfer request handshake
   * - ``be_xfer_room_o``
     - out
     - ``NUM_FUNC``
     - Room for a transfer request of each function (section 8.5)
   * - ``be_buf_rd_o``
     - out
     - ``buf_rd_t``
     - Buffer read request of one beat
   * - ``be_buf_rd_valid_o``, ``be_buf_rd_ready_i``
     - out, in
     - 1
     - Buffer read request handshake
   * - ``be_buf_rdata_i``
     - in
     - ``DATA_W``
     - Buffer read data
   * - ``be_buf_rdata_valid_i``
     - in
     - 1
     - Buffer read data valid. There is no ready, and the block always takes
       the data.
   * - ``be_buf_wr_o``
     - out
     - ``buf_wr_t``
     - Buffer write of one beat
   * - ``be_buf_wr_valid_o``, ``be_buf_wr_ready_i``
     - out, in
     - 1
     - Buffer write handshake
   * - ``be_done_o``
     - out
     - ``xfer_done_t``
     - Transfer done of one chunk
   * - ``be_done_valid_o``, ``be_done_ready_i``
     - out, in
     - 1
     - Transfer done handshake
   * - ``be_cpl_i``
     - in
     - ``be_cpl_t``
     - Completion of one command
   * - ``be_cpl_valid_i``, ``be_cpl_ready_o``
     - in, out
     - 1
     - Completion handshake
   * - ``be_abort_o``
     - out
     - ``be_abort_t``
     - Abort of one tag or of one function
   * - ``be_abort_valid_o``, ``be_abort_ready_i``
     - out, in
     - 1
     - Abort handshake
   * - ``be_abort_ack_i``
     - in
     - ``be_abort_t``
     - Echo of one abort
   * - ``be_abort_ack_valid_i``, ``be_abort_ack_ready_o``
     - in, out
     - 1
     - Abort acknowledge handshake

2.6 Firmware
------------

The firmware port is an APB4 completer with an interrupt output. Its ports
are listed below.

.. list-table:: Firmware ports
   :header-rows: 1
   :widths: 25 8 14 53

   * - Port
     - Dir
     - Width
     - Description
   * - ``apb_paddr_i``
     - in
     - 16
     - Byte address, dword aligned
   * - ``apb_psel_i``, ``apb_penable_i``
     - in
     - 1
     - APB select and enable
   * - ``apb_pwrite_i``
     - in
     - 1
     - Write
   * - ``apb_pwdata_i``
     - in
     - 32
     - Write data
   * - ``apb_pstrb_i``
     - in
     - 4
     - Write strobes, must be all ones
   * - ``apb_pprot_i``
     - in
     - 3
     - Ignored
   * - ``apb_pready_o``
     - out
     - 1
     - Ends the access phase
   * - ``apb_prdata_o``
     - out
     - 32
     - Read data
   * - ``apb_pslverr_o``
     - out
     - 1
     - Error response
   * - ``fw_irq_o``
     - out
     - 1
     - Level interrupt, high while any enabled status bit is set

2.7 Packed structures
---------------------

The back-end ports carry the packed structures of ``hn_pkg``. The tables
below give each field with its bit range, most significant field first.

.. list-table:: ``be_cmd_t`` (538 bits)
   :header-rows: 1
   :widths: 15 15 70

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 537:528
     - Tag of the command
   * - ``func``
     - 527:522
     - Function
   * - ``qid``
     - 521:512
     - Identifier of the SQ the command came from
   * - ``sqe``
     - 511:0
     - The 64-byte SQE as fetched. Byte k of the SQE is on bits 8k+7:8k,
       so dword d is on bits 32d+31:32d.

.. list-table:: ``be_xfer_t`` (78 bits)
   :header-rows: 1
   :widths: 15 15 70

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 77:68
     - Tag of the command
   * - ``dir``
     - 67
     - 0 (``DIR_TO_HOST``) moves buffer data to host memory for a host read.
       1 (``DIR_FROM_HOST``) moves host memory to the buffer for a host
       write.
   * - ``handle``
     - 66:51
     - Back-end buffer of 512 bytes that holds the chunk from byte 0
   * - ``offset``
     - 50:30
     - Byte offset of the chunk in the command's data, a multiple of 4
   * - ``len_dw``
     - 29:22
     - Chunk length in dwords, 1 to 128
   * - ``total``
     - 21:0
     - Total data length of the command in bytes, at most 2 MiB

.. list-table:: ``buf_rd_t`` (20 bits)
   :header-rows: 1
   :widths: 15 15 70

   * - Field
     - Bits
     - Meaning
   * - ``handle``
     - 19:4
     - Buffer
   * - ``beat``
     - 3:0
     - Beat of 32 bytes within the buffer, bytes 32b to 32b+31

.. list-table:: ``buf_wr_t`` (308 bits)
   :header-rows: 1
   :widths: 15 15 70

   * - Field
     - Bits
     - Meaning
   * - ``handle``
     - 307:292
     - Buffer
   * - ``beat``
     - 291:288
     - Beat of 32 bytes within the buffer
   * - ``data``
     - 287:32
     - Data, buffer byte 32b+k on bits 8k+7:8k
   * - ``strb``
     - 31:0
     - Byte strobes, dword granular

.. list-table:: ``xfer_done_t`` (27 bits)
   :header-rows: 1
   :widths: 15 15 70

   * - Field
     - Bits
     - Meaning
   * - ``handle``
     - 26:11
     - Buffer of the chunk
   * - ``tag``
     - 10:1
     - Tag of the command
   * - ``error``
     - 0
     - The chunk did not complete its DMA. The back end must not commit its
       data.

.. list-table:: ``be_cpl_t`` (57 bits)
   :header-rows: 1
   :widths: 15 15 70

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 56:47
     - Tag of the command
   * - ``status``
     - 46:32
     - ``status_t``, the CQE status field without the phase tag
   * - ``dw0``
     - 31:0
     - Dword 0 of the CQE

.. list-table:: ``be_abort_t`` (17 bits)
   :header-rows: 1
   :widths: 15 15 70

   * - Field
     - Bits
     - Meaning
   * - ``whole_func``
     - 16
     - 1 aborts every tag of ``func``, 0 aborts ``tag`` alone
   * - ``func``
     - 15:10
     - Function
   * - ``tag``
     - 9:0
     - Tag, 0 when ``whole_func`` is 1

.. list-table:: ``status_t`` (15 bits)
   :header-rows: 1
   :widths: 15 15 70

   * - Field
     - Bits
     - Meaning
   * - ``dnr``
     - 14
     - Do Not Retry
   * - ``more``
     - 13
     - More
   * - ``crd``
     - 12:11
     - Command Retry Delay
   * - ``sct``
     - 10:8
     - Status Code Type
   * - ``sc``
     - 7:0
     - Status Code

3. Host register BAR
====================

Each function has its own register BAR. The map below is the same for the
PF and every VF. Offsets and fields are defined in ``hn_regs_pkg`` and
``hn_regs.h``.

.. list-table:: Register BAR map
   :header-rows: 1
   :widths: 14 12 10 12 52

   * - Offset
     - Name
     - Size
     - Access
     - Reset value and note
   * - 0x0000
     - CAP
     - 64
     - RO
     - 0x0000_0020_1403_0FFF in both builds at ``DSTRD`` = 0 (section 3.1)
   * - 0x0008
     - VS
     - 32
     - RO
     - 0x0001_0300 (NVMe 1.3)
   * - 0x000C
     - INTMS
     - 32
     - RO
     - 0. Reserved, because the block signals MSI-X only. Writes are dropped.
   * - 0x0010
     - INTMC
     - 32
     - RO
     - 0. Reserved like INTMS.
   * - 0x0014
     - CC
     - 32
     - RW
     - 0
   * - 0x001C
     - CSTS
     - 32
     - RO
     - 0
   * - 0x0024
     - AQA
     - 32
     - RW
     - 0
   * - 0x0028
     - ASQ
     - 64
     - RW
     - 0
   * - 0x0030
     - ACQ
     - 64
     - RW
     - 0
   * - 0x1000 + (2y)(4 << CAP.DSTRD)
     - SQyTDBL
     - 32
     - WO
     - SQ y tail doorbell, reads 0
   * - 0x1000 + (2y+1)(4 << CAP.DSTRD)
     - CQyHDBL
     - 32
     - WO
     - CQ y head doorbell, reads 0

CAP.DSTRD is set by the ``DSTRD`` parameter of ``hn_nvme_fe``, which is 0
by default and may be 0 to 3. Doorbells lie at a stride of 4 << DSTRD bytes,
so with DSTRD = 0 the doorbell of SQ y is at 0x1000 + 8y and that of CQ y at
0x1000 + 8y + 4. The doorbell region covers queue identifiers 0 to 1023 and
ends at the end of the 64 KiB BAR, as the table below gives.

.. list-table:: Doorbell region by stride
   :header-rows: 1
   :widths: 15 20 25 40

   * - DSTRD
     - Stride (bytes)
     - Last offset
     - Queue identifiers
   * - 0
     - 4
     - 0x2FFF
     - 0 to 1023
   * - 1
     - 8
     - 0x4FFF
     - 0 to 1023
   * - 2
     - 16
     - 0x8FFF
     - 0 to 1023
   * - 3
     - 32
     - 0xFFFF
     - 0 to 959

A function has at most 514 queues, so every queue it can create has its
doorbells inside the region at each stride. With DSTRD above 0 the bytes of
the region between one doorbell dword and the next are undefined offsets.
Every other offset outside the table above is undefined as well
(section 3.5).

3.1 CAP
-------

CAP has the same value in both builds, apart from DSTRD, which follows the
``DSTRD`` parameter. Its fields are listed below.

.. list-table:: CAP fields
   :header-rows: 1
   :widths: 14 10 12 64

   * - Field
     - Bits
     - Value
     - Meaning
   * - MQES
     - 15:0
     - 4095
     - Queues hold up to 4096 entries
   * - CQR
     - 16
     - 1
     - Queues must be physically contiguous
   * - AMS
     - 18:17
     - 01b
     - Weighted round robin with urgent class is supported
   * - TO
     - 31:24
     - 20
     - 10 s in 500 ms units
   * - DSTRD
     - 35:32
     - ``DSTRD``
     - Doorbell stride of 4 << DSTRD bytes, 4 bytes by default
   * - NSSRS
     - 36
     - 0
     - NVM subsystem reset is not supported
   * - CSS
     - 44:37
     - 01h
     - NVM command set
   * - BPS
     - 45
     - 0
     - No boot partitions
   * - MPSMIN
     - 51:48
     - 0
     - 4 KiB
   * - MPSMAX
     - 55:52
     - 0
     - 4 KiB

All other bits read 0.

3.2 CC, CSTS and the admin queue registers
------------------------------------------

CC bits 0 and 4 to 23 are stored as written, and the other bits read 0. The
host must set CC.CSS to 000b and CC.MPS to 0. CC.AMS selects round robin
(000b) or weighted round robin with urgent class (001b). CC.IOSQES and
CC.IOCQES are stored and read back, but the block always uses 64-byte SQEs
and 16-byte CQEs.

An enable (CC.EN written from 0 to 1) takes CC, AQA, ASQ and ACQ as they are
when it is applied, which is at the write unless the write is deferred as
described below. If CC.CSS or CC.MPS is not 0, CC.AMS is neither 000b nor
001b, or AQA.ASQS or AQA.ACQS is 0, the function sets CSTS.CFS and does not
become ready. Otherwise the admin queues are created and CSTS.RDY is set to 1.
AQA holds ASQS in bits 11:0 and ACQS in bits 27:16, both 0-based, and its
other bits read 0. ASQ and ACQ hold address bits 63:12, and bits 11:0 read 0.
Writes to CC.CSS, CC.MPS, CC.AMS, AQA, ASQ and ACQ while CSTS.RDY is 1 are
stored and used at the next enable.

Every CC write is stored and answered at once. A write that changes CC.EN or
CC.SHN is deferred when the function is being reset, when an earlier change
of the same function is still being carried out, or when it is an enable
and the enable of another function is waiting to be served. A deferred
write is applied once the function is free again and no enable is waiting,
as a write of CC with the value CC then holds, so the last write wins. An
FLR discards a deferred write made before the FLR resets the registers.
Other functions are never held by a deferred write.

CSTS holds RDY in bit 0, CFS in bit 1 and SHST in bits 3:2. All other bits
read 0.

3.3 Doorbells
-------------

A doorbell write is accepted when all four strobes of its dword are set. A
write with some but not all of them is dropped, and an Invalid Doorbell
Write Value event is posted. A write with no strobe in the dword does nothing.
A write to the bytes between doorbells (DSTRD above 0) is dropped with no
event, and a read of them returns 0, as for any undefined offset.
A doorbell write is also dropped with an event in the cases below.

.. list-table:: Dropped doorbell writes
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Event
   * - The queue identifier is not below the function's VQ count
     - ``EVT_INVALID_DB_REG``
   * - The queue has not been created or has been deleted
     - ``EVT_INVALID_DB_REG``
   * - CSTS.RDY of the function is 0, or the function is being reset
     - ``EVT_INVALID_DB_REG``
   * - The value is greater than the queue size minus one
     - ``EVT_INVALID_DB_VALUE``
   * - Partial strobes in the dword
     - ``EVT_INVALID_DB_VALUE``

Where several rows apply, the first gives the event.
The block checks no other doorbell value. In particular an SQ tail that
overruns the SQ head or a CQ head that passes the CQ tail is taken as
written. The doorbell path never waits for the event FIFO. An invalid
doorbell event that cannot be posted at once is dropped, so a function that
writes bad doorbells cannot stall the doorbell path of other functions.

3.4 Access rules
----------------

Accesses follow the rules below.

- A write changes only the bytes whose strobes are set. A 64-bit register
  can be written as one 64-bit access or as two 32-bit halves, and each half
  takes effect when it is written.
- CAP, VS, CSTS, INTMS and INTMC are read-only. Writes to them are dropped.
- A beat accesses the aligned qword that holds its address. A beat of more
  than 8 bytes (AxSIZE above 3) accesses only that qword. Its other lanes
  read 0 and are not written.
- At DSTRD = 0 an 8-byte write to a doorbell pair is two doorbell writes,
  the SQ tail first and then the CQ head.
- Each beat of a burst is its own access at its own address. Beat
  addresses are counted as for INCR whatever the burst type.
- Every response is OKAY.
- Reads are answered in the order of their AR handshakes and writes in the
  order of their AW handshakes. A read reflects every write whose B response
  was sent before its AR handshake. Its order against a write still in flight
  is free.
- Read bursts are returned whole, without interleaving.

3.5 Undefined accesses
----------------------

A read of an undefined offset returns 0 and a write is dropped, with an OKAY
response and no event. An access whose function number is not below
``NUM_FUNC`` is undefined in both BARs.

4. MSI-X BAR
============

Each function has an MSI-X BAR with the same layout. The table starts at
offset 0 with 16 bytes per entry, and the PBA starts at offset 0x4000 with one
bit per vector. The map is listed below.

.. list-table:: MSI-X BAR map
   :header-rows: 1
   :widths: 22 18 60

   * - Offset
     - Name
     - Content
   * - 0x0000 + 16v
     - Message Address
     - Bits 31:2 of the address of vector v, bits 1:0 read 0
   * - 0x0004 + 16v
     - Message Upper Address
     - Bits 63:32 of the address
   * - 0x0008 + 16v
     - Message Data
     - Data of the message
   * - 0x000C + 16v
     - Vector Control
     - Bit 0 is the mask, bits 31:1 read 0
   * - 0x4000 + 8(v div 64)
     - Pending Bits
     - Bit (v mod 64) is the pending bit of vector v. Read-only.

Table entries and PBA qwords can be accessed with 32- or 64-bit accesses, and
a write changes only the bytes whose strobes are set. The function's vector v
is valid when v is below the function's VI count. An entry or pending bit of
a vector that is not valid reads 0 and drops writes. Every other offset is
undefined as in section 3.5.

After block reset every entry reads address 0, data 0 and masked, and every
pending bit is 0. When a VI slot is given to a function, its entry is
written masked with address and data 0. An FLR returns every entry of the
function to that state and clears its pending bits. A controller reset and a
secondary offline clear the pending bits and keep the table.

The MSI-X accesses of every function are served one at a time, on the
path that an FLR also uses to reset the table in step 5 of section 11.3.
While a table is being reset, the host accesses and the reset requests take
turns, so an access waits for at most three requests ahead of its own: two
of the reset and one host access of the other direction. A request takes 8
cycles for a valid vector and 5 for one that is not valid, and one cycle
more when its VI lookup waits behind a lookup of queue creation. Resource
commands that move VI slots and firmware map queries wait while an MSI-X
lookup waits (section 9.8), so it waits for nothing else. The requests ahead of
an access therefore hold it for at most 27 cycles, and longer only while a
write ahead of it that unmasks a pending vector waits for its message to be
taken. The clearing of the pending bits in step 5 of every function reset,
the scan that sends the pending vectors of a function when its MSI-X
Enable rises or its Function Mask falls, and the initialization of the
entry of each VI slot that a resource command gives to a function (section
9.8) also take turns with the MSI-X accesses, one vector or slot for each
request. Each request can therefore also wait for one step of a clear, a
scan or an initialization, 4 cycles at most, because a scan step that
finds no room for its message gives way without sending. A scan step gives
way once for each vector, so that direct events cannot keep taking the
room it needs. On its next turn it waits for room, and the access behind it
also waits until the message port takes one message. A PBA read is the
exception to the request figures above, because it looks up each of the 64
vectors of its qword in turn. It takes up to 132 cycles, or 196 when every
lookup waits, and it can be the host access of the other direction ahead of
a write. An access is therefore held for at most 27 + 4 × 4 = 43 cycles by
the requests and steps ahead of it, or 2 × 9 + 196 + 4 × 4 = 230 cycles
when a PBA read is among them. A register or doorbell write behind an MSI-X
write waits for it, because writes take effect in the order of their AW
handshakes (section 3.4).

A host write to the MSI-X table of a function is dropped, with an OKAY
response, from the start of its table reset until its registers are reset,
so the table is in its reset state when the FLR ends. A write accepted
earlier in the FLR is undone by the table reset, and one accepted after the
register reset is kept. A read during the table reset returns the entry as
it stands, which is its reset state once the reset has passed it. The PBA
of a function reads 0 while its pending bits are being cleared, which is
its value once the clear ends.

4.1 Messages
------------

A vector event raised by a CQE (section 6.4) either sends a message or sets
the pending bit. A message is sent only when the function's MSI-X Enable is
1, its Function Mask is 0 and the entry's mask is 0. Otherwise the pending
bit is set. When all three conditions become true for a vector whose pending
bit is set, its message is sent and the bit is cleared. The message carries
the entry's address and data at the time it is sent.

Each pending interval ends in exactly one message. Events that arrive while
the pending bit is set merge into it. No message is sent for a function that
is being reset, and vector events of such a function are dropped.

5. Host master transactions
===========================

5.1 IDs and bursts
------------------

The top two bits of the 7-bit master ID name the source, as listed below.

.. list-table:: Master ID partition
   :header-rows: 1
   :widths: 18 15 67

   * - ID
     - Channel
     - Source
   * - ``{00, s[4:0]}``
     - read and write
     - Data mover slot s
   * - ``{01, 0, f[3:0]}``
     - read
     - SQE fetch slot f
   * - ``{01, x[4:0]}``
     - write
     - CQE write
   * - ``{10, i[4:0]}``
     - read
     - PRP list read
   * - ``{11, x}``
     - none
     - Not used

Every burst is INCR with 32-byte beats. A burst carries at most 512 bytes of
data and never crosses a 4 KiB boundary. A data read that crosses a 512-byte
boundary of host memory is issued as two bursts with the same ID. A data
write is split at the same boundary, so no burst has more than 16 beats.
Write strobes cover exactly the bytes being written. An SQE fetch of n
entries reads n times 64 bytes, a CQE write is one beat with 16 strobes set,
and a PRP list read covers up to eight entries within one list page. A PRP
list read starts at the address of the entry it needs, rounded down to 32
bytes. ``AxUSER`` is the function for which the access is made. No read or
write is issued for a function that is being reset, disabled or offline,
other than one offered as the fence of its reset rises (section 11.3).

Read data may interleave between IDs and must return in order within one ID.
The block accepts R and B beats without waiting for any other AXI transfer.
``m_axi_bready_o`` can stay low while a vector event waits for
``msix_ready_i``, so ``msix_ready_i`` must not wait for a B handshake.
W beats follow AW order, and each write burst is sent whole.

5.2 Host memory errors
----------------------

An SLVERR or DECERR response is a host memory error. Its effect depends on
the access, as listed below.

.. list-table:: Host memory errors
   :header-rows: 1
   :widths: 30 70

   * - Access
     - Effect
   * - Data read or write
     - The command completes with Data Transfer Error. Its remaining chunks
       skip DMA and end with the error flag.
   * - PRP list read
     - As a data error, Data Transfer Error
   * - SQE fetch
     - CSTS.CFS is set for the function, fetching stops, the SQEs of the
       read are dropped and ``EVT_SQE_FETCH_ERROR`` is posted. SQEs of
       other reads already issued are handed on.
   * - CQE write
     - CSTS.CFS is set for the function, fetching stops and
       ``EVT_CQE_WRITE_ERROR`` is posted

5.3 Held SQE reads
------------------

The host may take as long as it likes to answer a read. An SQE read that it
holds delays the hand-off of its own SQEs and of every later fetch of the
same SQ, and the consumed head of that SQ, because both follow grant order.
The SQ is granted further fetches until it holds FETCH_SQ fetch slots, and
is then held aside until one of them is freed (section 7.2). Its function
is granted until it holds FETCH_FUNC slots (section 9.13). The tag
reservations of those fetches stay with the function until their SQEs land.

A held SQE read does not hold back the fetches of any other function. Of the
16 fetch slots, at least 16 - FETCH_FUNC (8 at the reset values) stay free
for the other functions, and the reads of other SQs land and are handed off
whatever the held read does. The other SQs of the function, its admin SQ
included, go on while it holds fewer than FETCH_FUNC slots. Each SQ with a
held read holds at most FETCH_SQ slots, so reads held for three SQs of any
functions still leave four slots to the rest at the reset values. The other
functions lose only the slots the held reads occupy and one turn of the
arbiter each time an SQ reaches its limit. With FETCH_FUNC and FETCH_SQ both
0, one held read can take every fetch slot, and no SQ of any function is
fetched until the host answers it.

6. Command flow
===============

6.1 Fetch
---------

An SQ tail doorbell that passes the checks of section 3.3 sets the SQ's tail.
The SQ then takes part in arbitration (section 7) while it holds entries and
its function has CSTS.RDY = 1, CSTS.CFS = 0, no shutdown in progress and
no reset in progress. Each grant names the SQ and a count of one to eight
entries, and the entries are fetched with one read burst.

The SQ head reported in a CQE is the consumed head. It advances over the
entries of a fetch once every SQE of that fetch has landed and every earlier
fetch of the same SQ has done so. The host may therefore reuse every entry up
to the reported head. The consumed head is read when the CQE is built, so a
CQE reports the consumed head at that time, not the position of its own
command.

A command whose FUSE field (CDW0 bits 9:8) is not 0, whose PSDT field (CDW0
bits 15:14) is 11b, or an admin command whose PSDT field is not 00b,
completes at once with Invalid Field in Command and is not dispatched. An
I/O command with PSDT 01b or 10b carries an SGL (section 6.5).
Every other I/O command is dispatched to the back end on ``be_cmd`` with a
tag, and every other admin command goes to the firmware mailbox. The block
does not check opcodes, namespaces or any other SQE field. The back end and
firmware answer those.

6.2 Data
--------

Data moves one chunk at a time at the request of the back end (section 8)
or of firmware (section 9.5). The PRP engine walks PRP1, PRP2 and PRP lists
of the command in order. PRP1 can have any dword offset. PRP2 is a second
page pointer when the data fits in two pages, and a list pointer otherwise,
as the NVM Express Base Specification defines. Only PRP2 as a list pointer
can have a qword offset. The last entry of a full list page is a chain
pointer to the next list page when more data remains. A PRP1 that is not
dword aligned, a PRP2 list pointer that is not qword aligned, or any other
PRP entry with a nonzero page offset, chain pointers included, completes the
command with PRP Offset Invalid. Every chunk of that command from the
failing entry on skips DMA and ends with the error flag. For a chain
pointer, these are the chunks from the data of the first entry after it,
and the list page it names is not read.

Data reads from the host are held in one of 32 read slots from the read
request until the data has been written to the back-end buffer. A function
may hold at most the number of read slots given by ``FW_SLOT_LIMIT.READ_FUNC``
(24 after reset, 0 for no bound below the 32). A data read that the host
holds, for example on a translation miss, delays its own chunk, and with it
the completion of that chunk's command. The data of other reads, of the same
function or of any other, is written to the back end and their chunks finish
while it is held. The rules below bound what held data reads of one
function may delay, with L the limit in force.

- A held read never delays the buffer writes or the Transfer done of a
  chunk of another function, once that chunk's reads have their slots.
- While a function holds L read slots, its further data reads wait inside
  the block in a wait list of four places shared by every function, and
  reads of other functions pass them while a place is free. Slots taken
  under the limit in force leave the other functions at least 32 minus L
  read slots. Slots taken before firmware lowered the limit keep their reads
  until they end.
- The PRP engine passes a data read segment of a function to the data
  mover only while the function's passed read segments that have not ended
  are fewer than L and those of all functions are fewer than the 32 read
  slots. A passed read segment therefore always finds a slot, and a further
  read segment of a function at its limit waits in the PRP engine with its
  chunk while its request holds its place at the back-end port (section
  8.5). With L = 0 one function can hold every read slot, and its held reads
  then delay the data reads of every function.
- The chunks of one command pass in order, and a chunk whose command has
  an earlier chunk waiting begins to wait when that chunk has passed. The
  read segments of a function's chunks that wait for read slots, of the
  function's L or of the 32 of all, pass in the order in which their chunks
  began to wait, and no chunk of the function that begins to wait later
  passes a read segment while one waits. A chunk that begins to wait with k
  PRP chunks of its function ahead of it passes the function's limit once
  at most 2(k + 1) of the function's read segments have ended since it
  began to wait. That is 18 at most,
  because the block holds at most eight back-end chunks and one firmware
  chunk of a function (section 8.5). An SGL chunk ahead of it counts one for
  each of its read segments instead of two. A limit lowered below the
  function's count adds the excess. The waits of one function never delay
  the reads of another beyond the read slots of all.
- The first waiting chunk of each function that is short only of the slots
  of all functions takes them in the order in which those chunks began to
  wait for them, and no later read segment takes a slot that the first of
  them needs.

The limit also bounds the data read bandwidth of one function, to L slots
of 512 bytes per read round trip. At the reset value and a host latency of
384 cycles, that is about 28 bytes a cycle, above the 20.6 bytes a cycle of
the link.

A PRP list read that the host answers late delays the chunks that need its
entries and the later chunks of the same command. A chunk of another
command of the same function that needs a list read while two list reads
of that function are outstanding waits until one of the function's reads
lands, and newer chunks of the function may be served first. The room bits
of the back-end port (section 8.5) keep the requests of one function from
filling the PRP engine's park slots, so no chunk of another function waits
for the held read. Two functions with held reads together hold at most 16
of the 20 places, so the other functions keep 4 places between them and
their rate falls accordingly. Held list reads of two or more functions can
also pin all eight lines, and list chunks of other functions then wait for
a line. A firmware transfer that
waits for a list read keeps ``FW_XFER_STATUS`` busy (section 9.5).

6.3 Completion
--------------

A command completes when its completion has arrived (from the back end, from
firmware or from the block itself) and none of its chunks is in flight. A
back-end completion may arrive before the command's chunks are done, and the
CQE then waits for them. A chunk stops holding its command's CQE once its
Transfer done is offered on ``be_done``. The CQE is written only after every
data write of the command has its B response.

The CQE has the NVMe layout. Dword 0 is the completion's dword 0, dword 2
holds the consumed SQ head and the SQ identifier, and dword 3 holds the CID,
the phase tag and the status. The phase tag is 1 on the first pass through a
CQ and inverts each time the CQ tail wraps. The CQ tail and phase are reset
when the CQ is created.

A CQ is full when advancing its tail would make it equal to its head. A CQE
for a full CQ is parked on that CQ and written when a head doorbell frees an
entry. Parked CQEs of one CQ are written in the order they were parked, and a
new CQE for a CQ that has parked CQEs waits behind them. A full CQ never
holds back CQEs of other CQs. Many SQs may share one CQ.

Each CQ carries a charge, which counts the commands granted from the SQs that
complete into it and not yet finished with. A grant adds its count to the
charge of its SQ's CQ. The charge falls by one when a CQE of the CQ is handed
to the CQE write, when a completion for the CQ is dropped (a fenced function,
a CQ that is not valid or the ``drop`` flag), and when a parked CQE leaves
the wait list without being written (an SQ deletion, a fence or a CQ
deletion). It falls by the count given back when the fetch unit gives back
the reservations of SQEs it drops (sections 9.7, 11.3 and 12). Parked CQEs
are part of the charge, so a CQ never has more parked CQEs than its charge.
A CQE handed to the write still holds its tag until its B response, which
does not wait for the host to reap the CQ.

Each function has a cap in force, C, set by its parking cap P
(``FW_PARK_CAP``, section 9.9) and its tag limit L (section 7.3). L - 10 is
the most tags a function can hold and still be granted I/O SQEs.

.. list-table:: Cap in force
   :header-rows: 1
   :widths: 40 60

   * - Parking cap
     - Cap in force C
   * - 0
     - None. The cap is off for the function.
   * - ``NUM_TAGS`` / 4, the reset value
     - The smaller of ``NUM_TAGS`` / 4 and (L - 10) / 2 rounded down, or 1
       when L is below 12
   * - Any other value
     - P, whatever the tag limit

The reset value therefore takes the tag limit into account, and firmware
that applies any other cap sets C itself. A CQ is capped while the cap is on
and its charge is at or above C. While a CQ is capped, the I/O SQs that
complete into it are not granted (section 7.2). A grant of an I/O SQ whose
CQ is not capped is never larger than C less the charge. The charge of an
I/O CQ therefore exceeds C only after C has been lowered, and a CQ that the
host stops reaping holds at most C tags of its function in commands not yet
handed to the CQE write. Every other SQ of the function keeps its turn. The
admin SQ is never held back by an I/O CQ.

The admin CQ of every function has a fixed cap in force of
``ADMIN_CQ_CAP`` (16) while the cap of its function is on, whatever the
parking cap and the tag limit. A parking cap of 0 turns it off together with
the caps of the I/O CQs. The admin CQ is charged like an I/O CQ, and admin
commands that firmware holds, such as Asynchronous Event Requests, are part
of its charge until their completions are handed to the CQE write or
dropped. While the admin CQ is capped, the admin SQ is not granted and is
held aside (section 7.2). An admin grant is of one SQE, so the charge of the
admin CQ exceeds 16 only after the cap was off, and an admin CQ that the
host stops reaping holds at most 16 tags of its function in commands not
yet handed to the CQE write. Only the admin SQ of that function
waits. Its I/O SQs and every other function are granted as before, and the
admin SQ is put back by the wake of the admin CQ once a head doorbell lets a
parked CQE be written.

At the reset value of P, C is ``NUM_TAGS`` / 4 at tag limits of ``NUM_TAGS``
/ 2 + 10 or more (522 in the large build, 138 in the small one), and (L - 10)
/ 2 below that. It also bounds the commands in flight of a busy CQ, to 3 at a
tag limit of 16 and to 27 at 64, where the tag limit alone would allow 14 and
62. Firmware that knows the queues of a function can lift the bound with
another parking cap. No I/O SQE is granted at a tag limit below 10, so C then
only decides the room that the arbiter reads.

The capped state of a CQ and the room left under its cap are decided again at
every change of its charge, with the cap in force at that time. A new parking
cap or tag limit (section 9.9) is applied to every valid CQ of the function
by a walk over the CQ slots, one slot a cycle. Each valid CQ of the function
needs one operation of the completion engine's pipeline, which decides its
room again. That operation yields to the other operations for at most 8
cycles and is then given the pipeline. Walks run one at a time, and a walk
that is requested while another runs starts when that one ends. The room of
the last CQ of a walk is written within 9 x ``NUM_VQ`` + 2 cycles of the
start of the walk, whatever other operations arrive. Cycles in which the
pipeline admits no operation at all are not counted, nor are the cycles in
which a walk that also flushes the parked CQEs of a fenced function waits
for a place in the flush queue. A grant made before the
walk reaches a CQ is limited by the room the CQ had under the old cap, and a
CQ whose charge is above a lowered cap stays capped until its charge falls
below it. A CQ stops being capped when its charge falls below C, or when C is
raised above the charge or the cap is turned off. A CQ is created with a
charge of 0 and uncapped. A CQ deletion leaves the charge as it stands. The
flush of its parked CQEs and reservations given back for its SQs still take
off from it, and the next creation in the slot sets it to 0. A function reset
waits until the function holds no tag and no reservation (section 11.3), so
the charges of its CQs are 0 when its queues are cleared, and a function
clear leaves none of its SQs held back.

A valid CQ whose room goes from 0 to above 0 is woken, unless the change is
made by the creation of the CQ. The completion engine keeps one wake bit per
CQ slot and offers the woken CQs to the arbiter one at a time, in slot order
from the slot after the last one taken. The arbiter compares the woken CQ
with the CQ of every SQ it holds aside and puts the matching SQs back on
their ready lists (section 7.2). An SQ held on a room of 0 that was read in
the cycle of the change of room, or earlier, is seen by the wake. A slot is
put back only if it is still held aside for that CQ when its turn comes, so
an SQ that is deleted, created again or cleared with its function after the
compare is passed by. The wake ends when every matching SQ is put back or
the room of the CQ is 0, and SQs it did not reach stay held aside for the
next wake of the CQ. A wake never waits for room. The creation and deletion
of a CQ and a function clear take back the wake bits of those CQs that have
not been offered, and a wake already offered is served as any other. A
change of room of the earlier CQ in the slot in the cycle before a creation
can still set the wake bit of the new CQ. That wake puts back only SQs held
aside for the new CQ while it has room, as any wake does.

The first SQ of a wake is put back within 16 cycles, counted from the first
cycle in which the room of its CQ is above 0 to the first cycle in which
that SQ is on its ready list again. The figure holds when no other wake bit
is set or served and no context event arrives in that time and the room
stays above 0, and it includes the start of a stopped clock. Each further SQ
takes at most 3 cycles, plus one for each context event. A set wake bit is
taken within 6 x ``NUM_VQ`` cycles of being set, plus one cycle for each
context event in that time. This bound allows 3 cycles for each wake and 3
for each SQ put back, because a pass over the wake bits serves every CQ at
most once and every held SQ belongs to one CQ.

A fetch whose SQ is deleted gives back its reservations when its read
returns, which can be after the SQ deletion has ended and after its CQ has
been deleted and created again. Every grant is charged when it is made. The
creation of a CQ marks as uncharged every grant and read that names its slot
and is still held by the arbiter or the fetch unit, including a grant that
the fetch unit takes in the cycle of the creation, and every give-back that
names the slot and has not been taken. An uncharged give-back returns its
tag reservations and leaves every charge as it stands, because the creation
set the charge to 0. A give-back taken in or before the cycle of the
creation is taken off the charge of the earlier CQ, if at all, before the
creation sets it to 0. Each CQ slot also has a 2-bit generation that advances at every
creation, and the grant names it. A give-back is taken off the charge only
when it is charged and names the generation of the CQ now in the slot. The
generation is kept as a second check, because no charged give-back outlives
a creation of its slot. The charge is kept from 0 to ``NUM_TAGS`` and never
falls below 0.

With k I/O CQs of one function stuck, those CQs hold at most k x C tags, and
the function's other I/O SQs are granted while the tags they use themselves
are at most L - 10 - k x C and the pool condition of section 7.3 holds. A
stuck admin CQ takes 16 more from the same room. At the reset value of P
and a tag limit of 12 or more, C is at most (L - 10) / 2, so one or two
stuck CQs always leave the other SQs a grant. Firmware keeps
the rule of section 9.11 for more.

In normal operation the charge bounds the commands in flight to one CQ at C,
so C should be set above the commands a CQ needs in flight. The
targets of section 14 are measured at the reset settings, with a cap in
force of 256.

The status codes the block itself produces are listed below. Every other
status comes from the back end or from firmware and is written as given.
Every status that the block writes into a CQE itself has DNR = 0. A
status that the block records for a command from a chunk error (the first
one recorded) replaces the status of its completion, whether the completion
arrived before or after the error. Dword 0 of that completion is written as
given. Only a command that completes at once (section 6.1) has dword 0
cleared.
Chunks of one command may finish in any order (section 8.2), so when two of
its chunks end with different errors, the status is that of the chunk whose
Transfer done (``be_done``, or ``fw_done`` for firmware) is given first,
which need not be the chunk of the lower offset.

.. list-table:: Status codes produced by the block
   :header-rows: 1
   :widths: 40 12 12 36

   * - Status
     - SCT
     - SC
     - Cause
   * - Invalid Field in Command
     - 0h
     - 02h
     - FUSE not 0, PSDT 11b, PSDT not 00b on an admin command, or PC = 0
       in a queue creation
   * - Data Transfer Error
     - 0h
     - 04h
     - Host memory error on data, a PRP list or an SGL segment
   * - Invalid SGL Segment Descriptor
     - 0h
     - 0Dh
     - SGL fault (section 6.5)
   * - Invalid Number of SGL Descriptors
     - 0h
     - 0Eh
     - SGL fault
   * - Data SGL Length Invalid
     - 0h
     - 0Fh
     - SGL fault
   * - SGL Descriptor Type Invalid
     - 0h
     - 11h
     - SGL fault
   * - PRP Offset Invalid
     - 0h
     - 13h
     - Bad PRP entry offset
   * - SGL Data Block Granularity Invalid
     - 0h
     - 1Eh
     - SGL fault
   * - Completion Queue Invalid
     - 1h
     - 00h
     - Queue command (section 9.7)
   * - Invalid Queue Identifier
     - 1h
     - 01h
     - Queue command
   * - Invalid Queue Size
     - 1h
     - 02h
     - Queue command
   * - Invalid Interrupt Vector
     - 1h
     - 08h
     - Queue command
   * - Invalid Queue Deletion
     - 1h
     - 0Ch
     - Queue command

6.4 Interrupts and coalescing
-----------------------------

After the B response of a CQE, the CQ's vector gets one event if the CQ was
created with interrupts enabled. An interrupt is therefore never sent before
its CQE has reached host memory.

Coalescing holds events per vector. Each function has an aggregation
threshold (THR, 0-based) and an aggregation time (TIME, in 100 µs units of
38,400 cycles). A vector with held events fires when THR + 1 events are held
or when its aggregation time is up, whichever comes first, and one message
then covers every event it holds. The time of a vector is counted from its
first held event, which is its first event after it last fired or was
cleared.

A vector whose time is up sends its message no earlier than TIME x 38,400 -
(S + 4) cycles and no later than TIME x 38,400 cycles after its first held
event, where S is the number of VI slots (514 in the large build, 130 in the
small). Both are counted from the B handshake of the CQE that raised the
first held event to the cycle in which ``msix_valid_o`` rises. The message is
later by every cycle that it waits behind other messages or MSI-X table
accesses or for ``msix_ready_i``, and by every cycle that the B response of
its first held event waits inside the block. Otherwise no CQE waits longer
than TIME units for its interrupt.

Every event fires at once when THR is 0, and also when TIME is 0 whatever
THR is, because TIME is the longest that an event may be held. An event
raised by a CQE of the admin CQ, and every event of a vector whose
coalescing is disabled (section 9.9), fire at once as well. An I/O CQ that
shares the admin CQ's vector is coalesced like any other. A new TIME
applies to the events a vector already holds, and a new THR is compared with
the held count at the vector's next event. A function clear (section 11.3)
drops the held events of the function's vectors without a message. The reset
values are THR = 0 and TIME = 0 with coalescing enabled on every vector.

6.5 Scatter gather lists
------------------------

An I/O command whose PSDT field (CDW0 bits 15:14) is 01b or 10b carries an
SGL in its data pointer. SGL1 is bytes 24 to 39 of the SQE, and the walk
starts from it. The metadata pointer goes to the back end with the SQE as
before, and the block moves no metadata, so PSDT 10b is walked exactly as
01b. PSDT 11b on any command, and any PSDT other than 00b on an admin
command, completes the command at dispatch with Invalid Field in Command.
Such a command is not sent to the back end or the mailbox and moves no
data.

Every SGL descriptor is 16 bytes. Bytes 7:0 hold the address, bytes 11:8
the length in bytes, and byte 15 the identifier, with the descriptor type
in bits 7:4 and the subtype in bits 3:0. Bytes 14:12 are reserved and are
not checked. The descriptors that the walk accepts are listed below.

.. list-table:: Accepted SGL descriptors
   :header-rows: 1
   :widths: 28 72

   * - Descriptor
     - Handling
   * - Data Block (type 0h, subtype 0h)
     - Its length bytes at its address are the next bytes of the transfer.
       Address and length must both be multiples of 4. A length of 0 is
       skipped and describes no bytes.
   * - Bit Bucket (type 1h, subtype 0h)
     - The address is not used, and the length must be a multiple of 4. In
       a controller-to-host transfer (``DIR_TO_HOST``) its length bytes are
       the next bytes of the transfer. They are taken from the back end's
       buffer and written nowhere. In a host-to-controller transfer
       (``DIR_FROM_HOST``) the descriptor is ignored, as the NVM Express
       Base Specification, section on the SGL Bit Bucket descriptor, gives
       for source data, and it describes no bytes.
   * - Segment (type 2h, subtype 0h)
     - Names the next SGL segment. The address must be a multiple of 8 and
       the length a non-zero multiple of 16. It may only be the last
       descriptor of a segment.
   * - Last Segment (type 3h, subtype 0h)
     - As Segment, and the segment it names is the last one, which holds
       no Segment or Last Segment descriptor.

SGL1 may be any of the four. When SGL1 is a Data Block or Bit Bucket, the
SGL is that one descriptor. A segment whose last descriptor is a Data
Block or Bit Bucket ends the SGL as a last segment does. The SGL may
describe more bytes than the command transfers. Descriptors past the last
byte of the transfer are never read, and an error in them is never
reported.

The walk checks each descriptor when it first needs its bytes, in the
order of the SGL, and fails the chunk that meets the first fault with the
status listed below. Each status is generic (SCT 0h).

.. list-table:: SGL faults
   :header-rows: 1
   :widths: 60 40

   * - Fault
     - Status
   * - Type 4h to Fh, or a subtype other than 0h, in any descriptor
     - SGL Descriptor Type Invalid (11h)
   * - Segment or Last Segment descriptor whose address is not a multiple
       of 8 or whose length is 0 or not a multiple of 16
     - Invalid SGL Segment Descriptor (0Dh)
   * - Segment or Last Segment descriptor that is not the last descriptor
       of its segment, or that lies in the segment a Last Segment
       descriptor named
     - Invalid SGL Segment Descriptor (0Dh)
   * - Data Block whose address or length is not a multiple of 4, or Bit
       Bucket whose length is not a multiple of 4
     - SGL Data Block Granularity Invalid (1Eh)
   * - The walk of one chunk would take more than 256 descriptors from
       host memory
     - Invalid Number of SGL Descriptors (0Eh)
   * - The chunk needs bytes past the last descriptor of the last segment
     - Data SGL Length Invalid (0Fh)
   * - Error response on a descriptor read
     - Data Transfer Error (04h)

The bound of 256 descriptors counts every descriptor that one chunk takes
from host memory into the walk, zero-length Data Blocks and Segment
descriptors included, and not SGL1, so a looped or degenerate list ends the
command instead of holding its tag. Every descriptor taken is checked whole:
the address of a zero-length Data Block is checked for granularity, and so
is the length of a Bit Bucket in a host-to-controller transfer, although
neither describes a byte. A descriptor with several faults fails with the
first of SGL Descriptor Type Invalid, SGL Data Block Granularity Invalid and
Invalid SGL Segment Descriptor.

A fault fails the chunk that met it and every later chunk of the command,
and no host access of the command is issued after it. Bytes that earlier
chunks and the earlier segments of the failing chunk moved stand, so a
failed command may have moved the leading bytes of its data, to host memory
or to the back end's buffers. Every failed chunk returns Transfer done with
the error flag, and the command completes with the status of its failed
chunks as section 6.3 gives it.

Descriptors are read from host memory in lines of up to four with the IDs
of the PRP list reads (section 5.1). A line starts at the address of the
next descriptor that the walk needs and holds the lesser of four
descriptors and the rest of its segment. Its read starts at that address
rounded down to 32 bytes, and a line that crosses 4 KiB is read as two
bursts. An error response on a beat fails the walk when it reaches a
descriptor that the beat held. A function has at most two list reads outstanding, PRP list
and descriptor reads together. A descriptor read that lands after its
command has completed, failed, been aborted or been reset is dropped.

A chunk's data is split into host segments at every descriptor end and at
every 4 KiB boundary of host memory, so no burst crosses 4 KiB. The part of
a chunk that lies in one Bit Bucket moves no data. Toward the back end's
buffer each segment is written with strobes that cover exactly its bytes,
and two segments can share a beat (section 8.2).

Firmware reports SGL support in the SGLS field of Identify Controller as
described in section 9.11.

7. Arbitration and tags
=======================

7.1 Across functions
--------------------

Functions with a grantable SQ share the fetch path by weighted deficit round
robin. Each function has a weight of 1 to 255 from firmware (a weight of 0
acts as 1, reset value 1). In each round a backlogged function receives a
quantum of eight SQEs times its weight, each grant takes its count from the
function's deficit, and a function whose deficit is used up waits for the
next round. A function with no grantable SQ loses its remaining deficit.
Over any interval in which a set of functions stays backlogged, each is
granted SQEs in proportion to its weight.

A function that holds FETCH_FUNC fetch slots or more (section 9.13) is
skipped until one of them is freed, so a function whose reads the host holds
does not slow the round of the others. It takes no turn meanwhile, keeps its
deficit and takes part in the refills of the rounds, up to two quanta, like
every function with an SQ on a ready list. A function whose SQs with
entries are all held aside (below and section 6.3) has none on a ready list
and holds one quantum when one of them comes back.

7.2 Inside a function
---------------------

The admin SQ always goes first. Among the I/O SQs the function uses round
robin when CC.AMS is 000b. When CC.AMS is 001b it uses weighted round robin
with urgent class. Urgent SQs then go before all others in round robin, and
the high, medium and low classes share the rest in the ratio HPW + 1, MPW + 1
and LPW + 1 (0-based weights from firmware), each class in round robin. The
class of an SQ is the QPRIO given at its creation.

The count of one grant is the smallest of the values below.

- 8
- The entries between the fetch head and the tail
- The entries before the queue wraps
- The entries before the next 4 KiB boundary of the queue memory
- 2 to the power of the function's arbitration burst (reset value 3, so 8)
- The tags the function can still reserve
- For an I/O SQ while the cap is on, the cap in force less the charge of
  its CQ (section 6.3)

The arbiter issues a grant every 4 cycles or faster.

A pop that ends without a grant, because the SQ is held aside or its
function lost its room, adds 2 cycles before the next grant.

An SQ that holds FETCH_SQ fetch slots or more (section 9.13) is not granted.
When it comes to the head of its ready list it is taken off the list without
a grant and held aside, at the cost of that one turn of its function and no
deficit. Its class and the other SQs of its function go on without it, the
I/O SQs when it is the admin SQ, and the other classes when it is the only
urgent SQ. It is put back on its ready list 5 cycles after one of its
fetch slots is freed, when no other arbiter operation is in the way, and is
held aside again if it is still at its limit when its turn comes, at most
once for each fetch slot of it that is freed. An SQ held aside for this
limit is not put back by a wake of its CQ. The weighted shares of the
classes hold among the SQs that are not held aside, so an SQ that reaches
its limit before its share is used gives the rest of its share to the other
classes. A test of the class shares therefore turns the limits off.

An SQ whose CQ is capped (section 6.3) is not granted. When it comes to the
head of its ready list it is taken off the list without a grant and held
aside. It costs that one turn each time its CQ becomes capped, and no turn
while it is held aside, so a stuck CQ does not slow the other SQs of its
function. The admin SQ is held aside in the same way while the admin CQ is
at ``ADMIN_CQ_CAP``, and the I/O SQs of its function go on. An SQ held
aside stays off its ready list until a wake of its CQ (section 6.3) puts it
back.

Each SQ slot has a turn bit, which is set when the SQ is granted and cleared
when the SQ is created. A wake puts back the SQs held aside for its CQ, each
at the tail of its ready list if it still holds entries. SQs with a clear
turn bit go first, and each group goes in slot order. A wake that finds the
turn bit of every SQ held aside for its CQ set clears those bits first. SQs
of one class that share a CQ at its cap therefore take the room that opens
in turn. An SQ of the CQ that is still on its ready list when the room
opens, because its turn has not yet come to find the CQ capped, can take
the room ahead of the SQs put back, so the turns hold among the SQs held
aside. The room falls only when a put-back SQ is granted, so a wake can
put back more SQs than the room lets through. Each of those is held aside
again and costs its function one more turn for that wake. The shares of
this section hold among SQs whose CQs are below their caps.

7.3 Tags
--------

Each command in flight holds one tag from 0 to ``NUM_TAGS`` - 1. Every tag
has a 4-bit generation that is incremented when the tag is freed. A tag is
freed after the B response of its CQE, or when its CQE is dropped, and never
while an abort that names it is outstanding. A tag that a function reset took
back from firmware is quarantined (section 9.12). It is not free again until
firmware acknowledges the reset event that named it.

Each function keeps a reserve of two tags for its admin commands, so that
they are fetched even when every I/O tag is held. The reserve is kept by the
conditions below, where a function's used tags are those it holds or has
reserved, its limit is L, and the free tags are those neither held nor
reserved by any function nor quarantined. A quarantined tag belongs to no
function, so it counts neither in used nor against L.

.. list-table:: Grant conditions
   :header-rows: 1
   :widths: 25 75

   * - Grant
     - Made only while
   * - I/O SQ
     - used + 8 is at most L - 2, and free - 8 is at least 2 x ``NUM_FUNC``
   * - Admin SQ
     - used + 1 is at most L, and at least one tag is free

An admin SQ grant is of one SQE. I/O commands therefore never take the last
two tags of a function's limit, nor the last 2 x ``NUM_FUNC`` free tags of
the pool (128 in the large build, 32 in the small one).

Firmware sets a tag limit per function (1 to ``NUM_TAGS``, reset value
``NUM_TAGS``). It counts every tag the function holds or has reserved. A
lower limit takes effect for later reservations and revokes no tag already
held. A limit below 10 leaves the function no I/O grants.

A parked CQE holds its command's tag until the CQE is written or discarded.
The charge of section 6.3 bounds the tags held by the commands of one CQ
whose CQEs have not been handed to the CQE write, so that a CQ the host
stops reaping cannot collect every I/O tag of its function.

8. Back-end channels
====================

8.1 Commands and completions
----------------------------

The back end takes I/O commands on ``be_cmd`` and answers each with exactly
one completion on ``be_cpl``, aborted or not. It may complete commands in any
order. A completion for a tag that the back end does not hold is dropped,
``EVT_STRAY_CPL`` is posted with the tag in its info field, and an assertion
fires in simulation.

8.2 Chunks
----------

For each chunk the back end sends a transfer request on ``be_xfer`` and later
receives one Transfer done on ``be_done``. The rules below apply.

- Requests of one tag come in increasing offset order, the first at offset
  0 and each starting where the previous one ended.
- Requests of one tag carry the same direction and total. ``offset`` plus
  4 times ``len_dw`` is at most ``total``.
- A request is made only for a tag that the back end holds, and none after
  the tag's completion. The completion is offered only once every request of
  the tag has been accepted, or in the same cycles as the last request while
  that request is still offered. The block may then accept the two in either
  order, but it always counts the request before the completion.
- The buffer named by ``handle`` holds the chunk's bytes from byte 0 and is
  owned by the block until Transfer done.
- The completion may come before the chunks are done. The CQE then waits for
  them. A completion waits for the Transfer done of every request of its tag
  that was accepted before it, in the same cycle, or after it while the
  request was already offered.
- ``be_xfer_ready_o``, ``be_cpl_ready_o`` and ``be_abort_ack_ready_o`` come
  from registers. Each channel enters the block through a buffer of two
  entries and is ready while the buffer has room, so no back-end ready
  depends on a valid of the same cycle.
- The back end may forget a tag once it has sent the tag's completion. A
  Transfer done that arrives after that is matched to its chunk by
  ``handle``, because the tag can be given to a new command as soon as the
  block has seen both the completion and every Transfer done.
- Transfer done of different chunks, the chunks of one tag included, comes
  in any order, not the order of the requests. The back end matches each to
  its chunk by ``handle``.

Toward the host the block reads the buffer with ``be_buf_rd``, one beat per
request. The back end returns the data on ``be_buf_rdata_i`` in request
order, one or more cycles after the request transfer, and the block always
takes it. From the host the block writes the buffer with ``be_buf_wr``, with
strobes that cover exactly the chunk's bytes. A chunk of several segments
is written as one run of beats per segment that moves data, and a beat that
two segments share is written once by each run with disjoint strobes. Each
run is written in increasing beat order and is never interleaved with
another run. The runs of different chunks, and the runs of one chunk, come
in any order. Bytes of a chunk that an SGL Bit Bucket covers in a
host-to-controller transfer do not exist, because the descriptor describes
no bytes there (section 6.5).

Transfer done comes after the last B response of a chunk toward the host,
and after the last buffer write of a chunk from the host. Every chunk
finished without its full DMA returns Transfer done with the error flag set,
and the back end must never commit that chunk's data. This is the case for a
chunk of a function being reset, a chunk at or after a bad PRP entry, a chunk
that met a host memory error, and every later chunk of a tag that has had an
error. The back end must not reuse the buffer before Transfer done.

8.3 Aborts
----------

The block sends an abort for one tag (``whole_func`` = 0) or for every tag of
one function (``whole_func`` = 1). The back end acknowledges each abort on
``be_abort_ack`` with the same value, after it has sent the completion of
every tag the abort names. A single-tag abort is sent only for a command that
was dispatched to the back end and has not completed. A whole-function abort
is sent once at each reset of the function and names the commands the back
end holds for it at that time. Commands of the function that are still
queued for dispatch at that time are dropped and never sent. No tag named by
an outstanding abort is freed, so an abort never reaches a reused tag.

8.4 Ordering summary
--------------------

The ordering rules the back end relies on, and those it must keep, are
collected below.

.. list-table:: Back-end ordering
   :header-rows: 1
   :widths: 50 50

   * - Rule
     - Kept by
   * - Chunk requests of one tag in increasing contiguous offset order
     - Back end
   * - Buffer read data in request order
     - Back end
   * - No chunk request after the tag's completion
     - Back end
   * - Exactly one completion per dispatched command
     - Back end
   * - Abort acknowledgement after the completions of every tag it names
     - Back end
   * - Completion may precede Transfer done, and the CQE waits
     - Block
   * - No tag with an outstanding abort is freed
     - Block
   * - No command sent after the whole-function abort of its reset
     - Block
   * - Transfer done with the error flag for every chunk without full DMA
     - Block
   * - Buffer writes of one segment in increasing beat order, never
       interleaved with those of another segment
     - Block
   * - Transfer done of a chunk from the host after its last buffer write
     - Block
   * - No order of Transfer done between chunks, nor of buffer writes
       between segments, even within one tag
     - Block

8.5 Room per function
---------------------

``be_xfer_room_o`` has one bit per function, driven from a register. The
back end presents a transfer request of function f (the function of the
tag's command) on ``be_xfer`` only in a cycle in which bit f is high, and
then holds it as every sender does until the transfer, whatever bit f does
meanwhile. An assertion in the block checks the first rule. A request
presented under this rule is accepted without waiting for a host read of any
function, as long as the read limit L (section 6.2) is 1 to 31.

The block counts the places held by requests. A place is held from the
request's transfer on ``be_xfer`` until the chunk's last segment has left
the PRP engine's segment queue for the data mover, or the engine has ended
the chunk without one. Until then the request can wait in the port's input
buffer, on its way to the PRP engine, in the park slots for a PRP list or
descriptor read, for an earlier chunk of its tag or for a read slot credit
(section 6.2), and in the segment queue. The
function of a request is known only once the tracker has read its tag, a
few cycles after the transfer, so requests not yet attributed are counted
against every function. The bits keep the rules below.

.. list-table:: Room bit rules
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Condition
   * - Safety
     - Bit f is low in every cycle in which the places of f plus the
       requests not yet attributed reach ``ROOM_FUNC`` (8), or the places
       of all functions plus those requests reach ``ROOM_TOTAL`` (20),
       counting the transfers of the cycle before. It therefore falls in the
       cycle after the transfer that takes the last place.
   * - Liveness
     - Bit f is high in the cycle after any cycle in which f's places plus
       the requests not yet attributed are fewer than ``ROOM_FUNC`` and all
       places plus those requests fewer than ``ROOM_TOTAL``, with no
       transfer in that cycle. A request is attributed in the third cycle
       after its transfer while the tracker has no other event. Under any
       load the tracker takes it within the wait bound of its event source
       (command tracker page, section 2.3), at most 129 cycles as the head
       of its input buffer, so a freed place always shows at the port, and
       within 6 cycles while the tracker is otherwise idle.
   * - Reset
     - The bits are 0 during block reset and until every tag is
       initialized, and are first high in cycle ``NUM_TAGS`` + 2, one cycle
       after ``be_xfer_ready_o`` (section 11.1). A function
       reset does not change the count, which returns to 0 as the
       function's chunks end without DMA.

A request for a tag that the back end does not hold breaks the rule of
section 8.2. The back end holds a tag from the cycle after the ``be_cmd``
handshake that gives it the tag until the handshake of the tag's
completion, and a request it offered in the cycle that completion was taken
still counts. Any other request is refused. It holds a place like any
request, counted against every function because it has none, and its
place is released when the PRP engine ends it. It moves no data, reads no
PRP list or descriptor, writes no walk state and counts no chunk of the tag,
so a command that holds the tag before or after it is not disturbed. Its Transfer done
returns with the error flag, and ``EVT_STRAY_CPL`` names its tag (section
9.10). The port never waits for firmware, so the event is dropped when the
tracker's event FIFO has no place for it.

Firmware transfers do not use these places. Firmware starts a transfer only
after its last one is done, and the PRP engine keeps one of its 24 park
slots for it.

9. Firmware interface
=====================

9.1 APB protocol
----------------

The firmware registers are 32 bits wide at dword addresses. The block may
hold PREADY low to add wait states, for instance while a posting write waits
for its receiver or a mailbox dword is read from RAM. An access to an
undefined address, a write to a read-only register, a write whose PSTRB is
not all ones, and the error cases named in the register tables end with
PSLVERR and change nothing. A read of a write-only register returns 0 without
error. PPROT is ignored.

Registers that name a command hold the tag in bits 9:0 and the generation in
bits 19:16, except ``FW_EVT_ACK``, which takes the info field of
``EVT_FUNC_RESET`` as it is (generation in bits 13:10). Posting writes
(``FW_CPL_STATUS``, ``FW_ABORT``, ``FW_CFG_APPLY``, ``FW_COAL_VEC``,
``FW_SHN_ACK``, ``FW_EVT_ACK``) end when their request has been taken by the
receiving unit. The readies behind these wait states come from registers,
so they do not depend on the back-end channels.

9.2 Register map
----------------

The firmware register map is listed below. Offsets and fields are defined in
``hn_regs_pkg`` and ``hn_regs.h``.

.. list-table:: Firmware register map
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Content
   * - 0x000
     - ``FW_ID``
     - RO
     - 0x484E_4645
   * - 0x004
     - ``FW_VERSION``
     - RO
     - 0x0001_0000, major in bits 31:16 and minor in bits 15:0
   * - 0x008
     - ``FW_NUM_FUNC``
     - RO
     - ``NUM_FUNC``
   * - 0x00C
     - ``FW_NUM_VQ``
     - RO
     - VQ slots (514 or 130)
   * - 0x010
     - ``FW_NUM_VI``
     - RO
     - VI slots (514 or 130)
   * - 0x014
     - ``FW_NUM_TAGS``
     - RO
     - ``NUM_TAGS``
   * - 0x018
     - ``FW_DEPTHS``
     - RO
     - Mailbox entries in bits 7:0 (32), event FIFO entries in bits 15:8
       (64), admin tag reserve in bits 23:16 (2)
   * - 0x040
     - ``FW_IRQ_STATUS``
     - RW1C
     - Interrupt status (section 9.3)
   * - 0x044
     - ``FW_IRQ_ENABLE``
     - RW
     - Interrupt enable, same bits, reset 0
   * - 0x080
     - ``FW_MBOX_STATUS``
     - RO
     - Mailbox entries held, bits 5:0
   * - 0x084
     - ``FW_MBOX_HEAD``
     - RO
     - Head entry (section 9.4)
   * - 0x088
     - ``FW_MBOX_POP``
     - WO
     - Any write removes the head entry
   * - 0x0C0 to 0x0FC
     - ``FW_MBOX_SQE``
     - RO
     - Dwords 0 to 15 of the head entry's SQE
   * - 0x100
     - ``FW_CPL_TAG``
     - RW
     - Tag and generation of the completion
   * - 0x104
     - ``FW_CPL_DW0``
     - RW
     - Dword 0 of the completion
   * - 0x108
     - ``FW_CPL_STATUS``
     - WO
     - Status in bits 14:0. The write posts the completion.
   * - 0x140
     - ``FW_XFER_TAG``
     - RW
     - Tag, generation and direction in bit 24
   * - 0x144
     - ``FW_XFER_HANDLE``
     - RW
     - Buffer handle, bits 15:0
   * - 0x148
     - ``FW_XFER_OFFSET``
     - RW
     - Byte offset in the command's data, bits 20:0
   * - 0x14C
     - ``FW_XFER_LEN``
     - RW
     - Chunk length in dwords, bits 7:0, 1 to 128
   * - 0x150
     - ``FW_XFER_TOTAL``
     - RW
     - Total data length of the command in bytes, bits 21:0
   * - 0x154
     - ``FW_XFER_GO``
     - WO
     - Any write starts the transfer
   * - 0x158
     - ``FW_XFER_STATUS``
     - RO
     - Busy 0, done 1, error 2, refused 3
   * - 0x180
     - ``FW_ABORT``
     - WO
     - Tag in bits 9:0, function in bits 29:24, whole function in bit 31.
       The write posts the abort.
   * - 0x1C0
     - ``FW_RSC_CMD``
     - RW
     - Op in bits 2:0, type in bit 4 (0 VQ, 1 VI), function in bits 13:8,
       count in bits 25:16
   * - 0x1C4
     - ``FW_RSC_GO``
     - WO
     - Any write starts the resource command
   * - 0x1C8
     - ``FW_RSC_STATUS``
     - RO
     - Busy 0, done 1, reason in bits 6:4
   * - 0x1CC
     - ``FW_RSC_DATA``
     - RO
     - Data word of the last query
   * - 0x200
     - ``FW_QCMD_TAG``
     - RW
     - Tag and generation of the admin command
   * - 0x204
     - ``FW_QCMD_OP``
     - RW
     - Op in bits 1:0, function in bits 13:8, queue identifier in bits 25:16
   * - 0x208
     - ``FW_QCMD_BASE_LO``
     - RW
     - Queue base address bits 31:12 in bits 31:12
   * - 0x20C
     - ``FW_QCMD_BASE_HI``
     - RW
     - Queue base address bits 63:32
   * - 0x210
     - ``FW_QCMD_SIZE``
     - RW
     - QSIZE (0-based) in bits 11:0, CQID in bits 25:16
   * - 0x214
     - ``FW_QCMD_ATTR``
     - RW
     - PC 0, IEN 1, QPRIO in bits 5:4, IV in bits 26:16
   * - 0x218
     - ``FW_QCMD_GO``
     - WO
     - Any write starts the queue command
   * - 0x21C
     - ``FW_QCMD_STATUS``
     - RO
     - Busy 0, done 1, refused 2, NVMe status in bits 30:16
   * - 0x240
     - ``FW_FUNC_SEL``
     - RW
     - Function for the per-function registers, bits 5:0
   * - 0x244
     - ``FW_ARB_CFG``
     - RW
     - Weight in bits 7:0 (reset 1), arbitration burst (log2) in bits 10:8
       (reset 3)
   * - 0x248
     - ``FW_ARB_PRIO``
     - RW
     - LPW in bits 7:0, MPW in bits 15:8, HPW in bits 23:16
   * - 0x24C
     - ``FW_TAG_LIMIT``
     - RW
     - Tag limit, bits 10:0, reset ``NUM_TAGS``
   * - 0x250
     - ``FW_COAL_CFG``
     - RW
     - THR in bits 7:0, TIME in bits 15:8
   * - 0x254
     - ``FW_PS_SET``
     - RW
     - Power state, bits 4:0
   * - 0x258
     - ``FW_CFG_APPLY``
     - WO
     - Sends staged settings to the selected function (section 9.9)
   * - 0x25C
     - ``FW_FUNC_STATE``
     - RO
     - Selected function: online 0, ready 1, power state in bits 12:8
   * - 0x260
     - ``FW_COAL_VEC``
     - WO
     - VI slot in bits 9:0, coalescing disable in bit 16. The write posts.
   * - 0x264
     - ``FW_PARK_CAP``
     - RW
     - Parking cap per I/O CQ in bits 10:0, reset ``NUM_TAGS`` / 4, 0 turns
       the cap off, that of the admin CQ included (section 6.3)
   * - 0x280
     - ``FW_TIMEOUT``
     - RW
     - Command timeout in cycles, 0 disables, reset 0
   * - 0x284
     - ``FW_PWR_IDLE``
     - RW
     - Unit idle cycles before gating in bits 15:0 (reset 64), APST enable
       in bit 31 (reset 0)
   * - 0x288
     - ``FW_PWR_APST``
     - RW
     - Function idle cycles before a non-operational state, reset 0
   * - 0x28C
     - ``FW_SHN_ACK``
     - WO
     - Function in bits 5:0. Acknowledges its shutdown.
   * - 0x290
     - ``FW_ONLINE_LO``
     - RO
     - Online state of functions 0 to 31
   * - 0x294
     - ``FW_ONLINE_HI``
     - RO
     - Online state of functions 32 to 63
   * - 0x298
     - ``FW_RDY_LO``
     - RO
     - CSTS.RDY of functions 0 to 31
   * - 0x29C
     - ``FW_RDY_HI``
     - RO
     - CSTS.RDY of functions 32 to 63
   * - 0x2A0
     - ``FW_SLOT_LIMIT``
     - RW
     - Fetch and data read slots of one function and one SQ (section
       9.13), reset 0x0018_0408. A write stops only later grants and reads,
       and slots already held keep their reads.
   * - 0x2C0
     - ``FW_EVT_STATUS``
     - RO
     - Events held, bits 6:0
   * - 0x2C4
     - ``FW_EVT_HEAD``
     - RO
     - Head event (section 9.10)
   * - 0x2C8
     - ``FW_EVT_POP``
     - WO
     - Any write removes the head event
   * - 0x2CC
     - ``FW_EVT_ACK``
     - WO
     - Tag in bits 9:0, generation in bits 13:10. Acknowledges an
       ``EVT_FUNC_RESET`` event (section 9.12). The write posts.

RW registers reset to 0 unless the table gives another value. Bits not named
read 0 and are ignored on write. Functions not below ``NUM_FUNC`` read 0 in
the online and ready registers.

9.3 Interrupt
-------------

``FW_IRQ_STATUS`` has the bits below. A bit is set by the event named, and
cleared by writing 1 to it. ``fw_irq_o`` is high while any bit is set in both
``FW_IRQ_STATUS`` and ``FW_IRQ_ENABLE``.

.. list-table:: Interrupt status bits
   :header-rows: 1
   :widths: 10 15 75

   * - Bit
     - Name
     - Set when
   * - 0
     - MBOX
     - An entry is pushed into the mailbox
   * - 1
     - EVT
     - An event is pushed into the event FIFO
   * - 2
     - XFER
     - A firmware transfer ends (done or refused)
   * - 3
     - RSC
     - A resource command ends
   * - 4
     - QCMD
     - A queue command ends (done or refused)

Because MBOX and EVT are set by each push, firmware clears them first and
then drains the mailbox or FIFO until it reads empty. A push after the clear
sets the bit again, so no entry is left without an interrupt.

9.4 Mailbox
-----------

The mailbox holds up to 32 admin commands in arrival order. ``FW_MBOX_HEAD``
gives the head entry's tag in bits 9:0, generation in bits 19:16, function
in bits 29:24 and a valid bit in bit 31 that is 1 while the mailbox is not
empty. ``FW_MBOX_SQE`` dword d is dword d of the head entry's SQE. These read
0 while the mailbox is empty. A write to ``FW_MBOX_POP`` removes the head
entry, and a pop of an empty mailbox ends with PSLVERR.

Admin commands go to the mailbox and I/O commands to ``be_cmd``, and each
destination is held back only by its own consumer. A full mailbox holds
back further admin commands of every function, while I/O commands are
fetched and dispatched as usual. A back end that holds ``be_cmd_ready_i``
low holds back further I/O commands, while admin commands reach the mailbox
as usual, an Abort included. Admin commands never wait for
``be_cmd_ready_i``, and I/O commands never wait for the mailbox. The SQEs
held back wait in the fetch slots and in the host's SQs. The reads of a
held destination keep at most the fetch slots listed below, so the other
destination always has a fetch slot.

.. list-table:: Fetch slots of a held destination
   :header-rows: 1
   :widths: 30 40 30

   * - Destination
     - Held back by
     - Fetch slots at most
   * - Mailbox (admin)
     - A full mailbox
     - 8 of 16
   * - ``be_cmd`` (I/O)
     - ``be_cmd_ready_i`` low
     - 15 of 16

These bounds apply together with the slot limits of section 9.13, so a
function or SQ at its limit takes no further slot whatever its
destination.

9.5 Completion post and firmware transfers
------------------------------------------

Firmware completes an admin command by writing ``FW_CPL_TAG`` and
``FW_CPL_DW0`` and then ``FW_CPL_STATUS``. The status is the CQE status
field without the phase tag, as in ``status_t``. A completion whose
generation no longer matches the tag, or whose command has been taken back
by a reset, is dropped without notice. The tracker takes the completion
when the write to ``FW_CPL_STATUS`` ends. For a completion it accepts, the
write ends only after the PRP engine has taken the context that ends the
command's transfers, so a transfer started by a write to ``FW_XFER_GO``
after that end is refused.

Firmware moves an admin command's data by chunks, with the same rules as the
back end (section 8.2): increasing contiguous offsets from 0, a length of 1
to 128 dwords, and a buffer handle in the back-end buffer space. The block
reads or writes that buffer on the back-end buffer ports. Firmware writes the
transfer registers and then ``FW_XFER_GO``. A go while the status shows busy,
with a length of 0 or above 128, or with an offset that is not a multiple of
4 ends with PSLVERR. ``FW_XFER_STATUS``
then shows busy until the chunk ends with done set, or with refused set when
the tag and generation do not name a live command. A command taken back by a
reset is not live, from the reclaim on and while its tag is quarantined.
Error is set with done
when the chunk finished without its full DMA. Done, error and refused stay
until the next go. A firmware chunk produces no ``be_done``.

9.6 Aborts
----------

A write to ``FW_ABORT`` posts one abort. With bit 31 set it aborts every
command of the function that the back end holds. With bit 31 clear it aborts
the named tag, and is forwarded to the back end only when that tag belongs to
the named function and is held by the back end. Otherwise it is dropped.
Firmware finds the tag of a host Abort command's target in its own record of
the commands the back end holds, because ``be_cmd`` carries the tag, the SQ
identifier and the SQE with its CID. Every abort sent to the back end posts
``EVT_ABORT_DONE`` when it is acknowledged.

9.7 Queue commands
------------------

Firmware creates and deletes I/O queues for Create and Delete I/O SQ and CQ
commands. It writes the queue command registers, with the admin command's
tag and generation in ``FW_QCMD_TAG``, and then ``FW_QCMD_GO``. A go while
busy ends with PSLVERR. The block first checks the tag and generation. If they
no longer name a live command, the queue command ends with refused set and
no change. Otherwise it is carried out and ends with done set and an NVMe
status, which has DNR = 1 unless it is Success. The ops are listed below.

.. list-table:: Queue command ops
   :header-rows: 1
   :widths: 10 20 70

   * - Op
     - Name
     - Fields used
   * - 0
     - Create I/O SQ
     - Function, QID, base, QSIZE, CQID, QPRIO, PC
   * - 1
     - Create I/O CQ
     - Function, QID, base, QSIZE, IV, IEN, PC
   * - 2
     - Delete I/O SQ
     - Function, QID
   * - 3
     - Delete I/O CQ
     - Function, QID

The checks are made in the order below, and the first that fails gives the
status. A command that passes all of them completes with Success.

.. list-table:: Queue command checks
   :header-rows: 1
   :widths: 20 50 30

   * - Op
     - Check
     - Status
   * - All
     - The function is ready and not being reset
     - Invalid Queue Identifier
   * - Create SQ or CQ
     - QID is not 0, is below the function's VQ count and names no existing
       queue of that kind
     - Invalid Queue Identifier
   * - Create SQ or CQ
     - QSIZE is 1 to 4095
     - Invalid Queue Size
   * - Create SQ
     - CQID names an existing I/O CQ of the function
     - Completion Queue Invalid
   * - Create CQ
     - IV is below the function's VI count
     - Invalid Interrupt Vector
   * - Create SQ or CQ
     - PC is 1
     - Invalid Field in Command
   * - Delete SQ or CQ
     - QID is not 0 and names an existing queue of that kind
     - Invalid Queue Identifier
   * - Delete CQ
     - No SQ is attached to the CQ
     - Invalid Queue Deletion

The QID, CQID and IV fields hold 10, 10 and 11 bits. Firmware must answer a
command whose value does not fit with the status of the matching check
itself. The base address is the queue's PRP1, and its bits 11:0 are
ignored.

An SQ deletion first removes the SQ from arbitration, then waits until the
SQ has left its ready list and every command fetched from it has completed,
and then ends. The deletion starts in the tenth cycle after the last cycle of
the ``FW_QCMD_GO`` write, and later by the cycles in which the tracker, the
doorbell path, the resource maps or the units that take the context change
are busy. An SQE read of the SQ that was first offered before the start, or
in the cycle after it, and a CQE already handed to the CQE write, may still
be issued. From the start of the deletion, CQEs of the SQ's commands,
parked or new, are discarded and their tags freed. The back end still
completes the commands it holds, and firmware may abort them. A CQ deletion
ends at once.

9.8 Resource commands
---------------------

Firmware applies Virtualization Management through resource commands. It
writes ``FW_RSC_CMD`` and then ``FW_RSC_GO``. A go while busy ends with
PSLVERR. The command ends with done set and a reason code, and a refused
command changes nothing. The reason codes are listed below.

.. list-table:: Resource reason codes
   :header-rows: 1
   :widths: 10 28 62

   * - Code
     - Name
     - Meaning
   * - 0
     - ``RSC_OK``
     - Carried out
   * - 1
     - ``RSC_ERR_NOT_OFFLINE``
     - The secondary is online
   * - 2
     - ``RSC_ERR_TOO_MANY``
     - The count passes 64 for a secondary, or the free resources plus those
       the function holds
   * - 3
     - ``RSC_ERR_TOO_FEW``
     - The secondary holds too few resources to go online
   * - 4
     - ``RSC_ERR_INVALID_CTRL``
     - The function is not a valid target of the op
   * - 5
     - ``RSC_ERR_SEQUENCE``
     - The op is not allowed at this time

The ops are listed below. "Count" is the count field of ``FW_RSC_CMD``, and
the type field selects VQ or VI resources.

.. list-table:: Resource ops
   :header-rows: 1
   :widths: 8 22 42 28

   * - Op
     - Name
     - Action
     - Refused with
   * - 0
     - ``RSC_SET_COUNT``
     - Sets the flexible resources of secondary ``func`` to count. The
       function's identifiers 0 to count - 1 are mapped, taking slots from
       the free pool or giving back the highest identifiers.
     - INVALID_CTRL if ``func`` is 0 or not below ``NUM_FUNC``, NOT_OFFLINE,
       TOO_MANY
   * - 1
     - ``RSC_ONLINE``
     - Brings secondary ``func`` online. Already online is OK.
     - INVALID_CTRL, TOO_FEW unless it holds at least 2 VQ and 1 VI
   * - 2
     - ``RSC_OFFLINE``
     - Takes secondary ``func`` offline. Ends after the function's reset.
       Already offline is OK. A secondary that is not enabled goes offline
       at once, without a reset or ``EVT_RESET_DONE``, and one that is
       being reset does so when that reset ends.
     - INVALID_CTRL
   * - 3
     - ``RSC_QUERY_FUNC``
     - Data bits 9:0 are the flexible resources ``func`` holds. For
       function 0, bit 31 is 1 while a primary allocation is pending and
       bits 25:16 are its count. Bits 25:16 are valid only while bit 31 is
       1.
     - INVALID_CTRL if ``func`` is not below ``NUM_FUNC``
   * - 4
     - ``RSC_QUERY_POOL``
     - Data bits 9:0 are the free flexible resources, not counting those
       reserved for a pending primary allocation
     - Never
   * - 5
     - ``RSC_PRIMARY_SET``
     - Makes count the pending flexible allocation of the primary, replacing
       any earlier one. Its growth over the current allocation is reserved at
       once. It is applied at the primary's next FLR.
     - INVALID_CTRL if ``func`` is not 0, TOO_MANY
   * - 6
     - ``RSC_PRIMARY_RESTORE``
     - Sets the primary's flexible allocation to count at once
     - INVALID_CTRL if ``func`` is not 0, TOO_MANY, SEQUENCE once CSTS.RDY of
       the primary has been 1 since block reset
   * - 7
     - ``RSC_QUERY_MAP``
     - Data bit 31 is 1 when identifier count of ``func`` is mapped, and bits
       9:0 are its slot
     - INVALID_CTRL if ``func`` is not below ``NUM_FUNC``

A command that changes a count moves one slot at a time. Each slot moved
takes the map of its type for one cycle, and a VI slot given to a function
also waits for the MSI-X unit to initialize its entry, which takes turns
with MSI-X accesses (section 4). The VQ map is also read by the doorbell
path, and the VI map by queue creation and by MSI-X accesses. A move takes
turns with the doorbell path and queue creation, one slot for each of their
lookups while they wait. A doorbell lookup therefore waits for at most one
slot moved or one map query, and a lookup of queue creation for at most one
slot moved or one map query and one MSI-X lookup. A VI move, and the map
query of ``RSC_QUERY_MAP``, wait while an MSI-X access waits for the VI
map, so resource commands do not hold MSI-X accesses.

Resources of a secondary change only while it is offline, and a flexible
slot has one owner at a time. The primary always keeps its two private
resources of each type, so its queues 0 and 1 and its vectors 0 and 1 never
move. A pending primary allocation is applied during the primary's FLR,
before its queues are cleared, and a block reset discards it. Firmware must
restore a persisted primary allocation with ``RSC_PRIMARY_RESTORE`` before
the primary is first enabled, because a pending allocation made then would
wait for an FLR.

9.9 Per-function settings
-------------------------

Firmware stages settings in ``FW_ARB_CFG``, ``FW_ARB_PRIO``,
``FW_TAG_LIMIT``, ``FW_COAL_CFG``, ``FW_PS_SET`` and ``FW_PARK_CAP``, selects
the function in
``FW_FUNC_SEL`` and writes ``FW_CFG_APPLY``. Each bit set in that write sends
one group to the selected function, as listed below. The staging registers
keep their values and read back what was written, not the function's
setting.

.. list-table:: Apply bits
   :header-rows: 1
   :widths: 10 30 60

   * - Bit
     - Group
     - Takes effect
   * - 0
     - ``FW_ARB_CFG`` and ``FW_ARB_PRIO``
     - At the function's next arbitration decision
   * - 1
     - ``FW_TAG_LIMIT``
     - For later tag reservations, and for the cap in force of each CQ of
       the function after a walk over the CQs (section 6.3)
   * - 2
     - ``FW_COAL_CFG``
     - For events after the write
   * - 3
     - ``FW_PS_SET``
     - At once
   * - 4
     - ``FW_PARK_CAP``
     - For each CQ of the function, after a walk over the CQs (section 6.3)

``FW_COAL_VEC`` sets the coalescing disable bit of one VI slot. The reset
values are weight 1, arbitration burst 3, LPW, MPW and HPW 0, tag limit
``NUM_TAGS``, THR 0, TIME 0, power state 0, coalescing enabled and parking
cap ``NUM_TAGS`` / 4 (256 in the large build, 64 in the small one). The
parking cap limits the charge of each I/O CQ of the function, and its reset
value follows the tag limit (section 6.3). Any value but 0 leaves the cap of
the admin CQ at 16. The settings are kept across every function reset, and firmware
restores NVMe feature defaults where the NVM Express Base Specification
requires it.

9.10 Events
-----------

The event FIFO holds 64 events. ``FW_EVT_HEAD`` gives the code in bits 4:0,
a valid bit in bit 7 that is 1 while the FIFO is not empty, the function in
bits 13:8 and the info field in bits 31:16. A write to ``FW_EVT_POP``
removes the head event, and a pop of an empty FIFO ends with PSLVERR. When
the FIFO is full, units that post events wait, except the doorbell path
(section 3.3) and the refusal of a transfer request (section 8.5). The
event codes are listed below.

.. list-table:: Event codes
   :header-rows: 1
   :widths: 6 26 40 28

   * - Code
     - Name
     - Meaning
     - Info
   * - 0
     - ``EVT_INVALID_DB_REG``
     - A doorbell write was dropped because its queue does not exist or the
       function is not ready
     - Queue identifier in bits 9:0, bit 15 set for a CQ doorbell
   * - 1
     - ``EVT_INVALID_DB_VALUE``
     - A doorbell write was dropped for its value or partial strobes
     - As code 0
   * - 2
     - ``EVT_SQE_FETCH_ERROR``
     - Host memory error on an SQE fetch, CSTS.CFS set
     - SQ identifier
   * - 3
     - ``EVT_CQE_WRITE_ERROR``
     - Host memory error on a CQE write, CSTS.CFS set
     - SQ identifier of the command
   * - 4
     - ``EVT_CMD_TIMEOUT``
     - A command passed the timeout
     - Tag
   * - 5
     - ``EVT_STRAY_CPL``
     - A back-end completion or transfer request for a tag the back end
       does not hold was refused (sections 8.1 and 8.5). The function field
       is 0. The event of a transfer request is dropped when it cannot be
       posted at once.
     - Tag in bits 9:0, bit 15 set for a transfer request
   * - 6
     - ``EVT_FUNC_RESET``
     - A reset took back an admin command held by firmware. Its tag is
       quarantined until firmware writes the info field to ``FW_EVT_ACK``.
     - Tag in bits 9:0, and the generation the command had in bits 13:10
   * - 7
     - ``EVT_CC_ENABLE``
     - CSTS.RDY of the function became 1
     - 0
   * - 8
     - ``EVT_CC_DISABLE``
     - CC.EN of the function went from 1 to 0 and its reset started
     - 0
   * - 9
     - ``EVT_SHUTDOWN``
     - The function's shutdown drain finished. Firmware must flush and write
       ``FW_SHN_ACK``.
     - CC.SHN in bits 1:0
   * - 10
     - ``EVT_FLR``
     - An FLR of the function started
     - 0
   * - 11
     - ``EVT_RESET_DONE``
     - A reset of the function ended
     - Kind in bits 1:0: 0 controller reset, 1 FLR, 2 secondary offline
   * - 12
     - ``EVT_ABORT_DONE``
     - The back end acknowledged an abort
     - Tag in bits 9:0, bit 15 set for a whole-function abort

9.11 Firmware duties
--------------------

Firmware handles every admin command that reaches the mailbox. It answers
each exactly once with a completion carrying the tag and generation from the
mailbox, except a command taken back by a reset. The usual mapping is given
below.

.. list-table:: Admin command handling
   :header-rows: 1
   :widths: 32 68

   * - Admin command
     - Firmware action
   * - Create and Delete I/O SQ and CQ
     - Queue command (section 9.7), then a completion with its status
   * - Identify
     - Builds the data and writes it to the host with firmware transfers.
       CNS 14h and 15h are built from ``RSC_QUERY_FUNC``,
       ``RSC_QUERY_POOL``, the online registers and the fixed limits.
   * - Virtualization Management
     - Primary Flexible Allocation to ``RSC_PRIMARY_SET``, Secondary Offline
       to ``RSC_OFFLINE``, Secondary Assign to ``RSC_SET_COUNT`` and
       Secondary Online to ``RSC_ONLINE``
   * - Get and Set Features
     - Arbitration, Interrupt Coalescing, Interrupt Vector Configuration and
       Power Management through the per-function settings. Number of Queues
       from ``RSC_QUERY_FUNC``.
   * - Abort
     - ``FW_ABORT`` for the target tag
   * - Asynchronous Event Request
     - Held until an event is to be reported. It is never timed out and does
       not hold back a shutdown.

The resource reason codes map onto NVMe status codes as listed below.

.. list-table:: Virtualization Management status
   :header-rows: 1
   :widths: 35 65

   * - Reason
     - Status (command specific)
   * - ``RSC_ERR_NOT_OFFLINE``
     - Invalid Secondary Controller State (20h)
   * - ``RSC_ERR_TOO_MANY``
     - Invalid Number of Controller Resources (21h)
   * - ``RSC_ERR_TOO_FEW``
     - Invalid Secondary Controller State (20h)
   * - ``RSC_ERR_INVALID_CTRL``
     - Invalid Controller Identifier (1Fh)

Firmware also has these duties.

- It reports SGLS in Identify Controller as 0005_0002h: SGLs supported with
  dword alignment and granularity (bits 1:0 = 10b), the SGL Bit Bucket
  descriptor (bit 16) and SGLs longer than the transfer (bit 18). Keyed,
  transport and offset descriptors, byte-aligned metadata buffers and
  metadata SGLs are not supported (bits 2, 17, 19, 20 and 21 are 0).
- It drains the event FIFO and completes held Asynchronous Event Requests
  for invalid doorbell writes and other reportable events.
- On ``EVT_FUNC_RESET`` it forgets the held command whose tag and
  generation the event names, and keeps a newer command on the same tag.
  Once it will make no further request for the forgotten command, it writes
  the event's info field to ``FW_EVT_ACK``, exactly once for each event
  (section 9.12).
- On ``EVT_SHUTDOWN`` it flushes and writes ``FW_SHN_ACK`` with the
  function.
- It takes the secondaries offline where the NVM Express Base Specification,
  Virtualization Enhancements, requires it on a reset of the primary. The
  block does not change the secondaries' state on a primary reset.
- Before the primary is first enabled after block reset, it restores the
  primary allocation and assigns secondary resources as persisted.
- It refuses Secondary Online itself while the primary is not ready.
- It sets each function's parking cap for the number of its CQs that may
  be stuck at once. With a tag limit of L and a cap in force of C, k stuck
  CQs hold at most k x C tags, and the function's other I/O SQs are granted
  while the tags they use themselves are at most L - 10 - k x C and the free
  tags of the pool stay at 2 x ``NUM_FUNC`` + 8 or more (section 7.3). For
  the k it must allow for, firmware keeps k x C at most L - 10 - R, where R
  is the tags the other SQs are to keep for their own commands.
- It keeps the tag limits of all functions summed to at most ``NUM_TAGS`` -
  2 x ``NUM_FUNC`` - 8 (888 in the large build, 216 in the small one) where
  stuck CQs of one function must not hold back I/O of the others. Only then
  does the pool condition never stop a grant. The reset settings do not meet
  this rule. A function alone at them has C = 256 and may hold 888 tags, so
  three stuck CQs leave its other SQs 120 tags, and a fourth stops the I/O of
  that function and of every other function. The small build is the same,
  with C = 64, 216 tags and 24 left after three.
- It holds at most 8 Asynchronous Event Requests of a function at once (an
  Asynchronous Event Request Limit of 7 or less in Identify Controller).
  Held requests are part of the charge of the admin CQ, whose cap in force
  is ``ADMIN_CQ_CAP`` (16, section 6.3), so the other 8 are left for admin
  commands in flight. A function whose admin commands held by firmware
  reach 16 gets no further admin grant until one of them completes.
- It counts a stuck admin CQ as 16 more tags in the rule above. A function
  whose host stops reaping its admin CQ holds at most 16 tags in it, unless
  firmware has turned the function's cap off.

9.12 Quarantine of reclaimed tags
---------------------------------

A tag that a function reset takes back from firmware is quarantined. The
command is completed with its CQE dropped, its tag is freed and its
generation moves on as for any other command, but the tag is then held out
of the free list. It returns to the free list only after firmware writes
``FW_EVT_ACK`` with the tag and the generation that the ``EVT_FUNC_RESET``
event gave. An acknowledgement may be written before the dropped CQE has
freed the tag. The outcomes of a write to ``FW_EVT_ACK`` are listed below.

.. list-table:: Acknowledgement outcomes
   :header-rows: 1
   :widths: 45 55

   * - Write
     - Outcome
   * - Tag quarantined, generation as in its event
     - The tag leaves quarantine. It is pushed to the free list when it is
       freed, or at once if it has been freed already.
   * - Tag not quarantined, or generation not the one in its event
     - Dropped without notice
   * - A second acknowledgement of the same event
     - Dropped, because the tag is no longer quarantined

A write to ``FW_EVT_ACK`` with every PSTRB bit set is a posting write. It
ends without PSLVERR when the tracker has taken it, whatever its outcome. An
acknowledgement that names a live command has no effect on it.

A quarantined tag belongs to no function. It is not counted among the tags
of the function for step 4 of section 11.3, for ``trk_busy``, for the
shutdown drain or against the function's tag limit, so the reset ends
without waiting for the acknowledgement. The reset still waits for room in
the event FIFO to post each ``EVT_FUNC_RESET``, and for the mailbox to take
a command of the function that it offers at the fence, so firmware that
stops draining the event FIFO or the mailbox holds up a reset. It is not free either. It is left out of the
free tags of section 7.3, so it lowers the room of every function until it
is acknowledged. There is no limit on the number of quarantined tags other
than ``NUM_TAGS``. Firmware that never acknowledges loses those tags until
block reset, and once fewer than 2 x ``NUM_FUNC`` + 8 tags are free no I/O
SQ is granted. Block reset empties the quarantine.

Every firmware request for the reclaimed command is refused from the reclaim
on, while the tag is quarantined and after it leaves quarantine: a
completion is dropped, a transfer ends with refused set and a queue command
ends with refused set. After the acknowledgement firmware must make no
request for the command. The generation check refuses such a request until
the tag has been reused 16 times and its 4-bit generation comes round again.

9.13 Slot limits
----------------

``FW_SLOT_LIMIT`` bounds the fetch slots and data read slots that one
function, or one SQ, may hold, so that reads the host holds for one function
leave slots to the others (section 5.3). It applies to every function alike
and is kept across function resets. Its fields are listed below.

.. list-table:: FW_SLOT_LIMIT fields
   :header-rows: 1
   :widths: 10 16 10 64

   * - Bits
     - Field
     - Reset
     - Content
   * - 4:0
     - FETCH_FUNC
     - 8
     - Fetch slots that one function may hold, 1 to 16
   * - 12:8
     - FETCH_SQ
     - 4
     - Fetch slots that one SQ may hold, 1 to 16
   * - 21:16
     - READ_FUNC
     - 24
     - Data read slots of the data mover that one function may hold, 1 to 32

A field of 0, or above the pool (16 fetch slots, 32 read slots), sets no
bound below the pool. A fetch slot counts against its function and SQ from
its grant until every SQE of the read has been handed on or given back, and
a read that is dropped (a deleted SQ, a function reset, an error) counts
until its data has landed.

A write takes effect for fetch grants decided from the second cycle after
the write and for data reads issued after it. Slots already held above a
lowered limit keep their reads, and only new grants and reads are stopped. A
grant decided for a function before the write may still be issued, at most
one per function. An SQ held aside for FETCH_SQ stays held aside until one
of its fetch slots is freed, so a raised FETCH_SQ reaches it only then.

FETCH_SQ resets to half of FETCH_FUNC, so that an SQ whose read is held
leaves its function four slots for its admin SQ and its other SQs. Four
reads of eight SQEs still let one SQ fetch 32 SQEs per host round trip, one
every 13 cycles at a latency of 384 cycles. Firmware should keep FETCH_SQ
below FETCH_FUNC. With FETCH_SQ at or above FETCH_FUNC, one held read can
stop every SQ of its function, admin SQ included, until the host answers.

10. Power
=========

Each function has a power state from 0 to 31. State 0 is the operational
state and every other state is non-operational. Firmware sets a function's
state with ``FW_PS_SET``. With APST enabled, a function with no doorbell
write for ``FW_PWR_APST`` cycles moves to state 1. A doorbell write to a
function in a non-operational state returns it to state 0.

A gated unit's clock enable falls after the unit has been idle for
``FW_PWR_IDLE`` cycles and rises before work reaches it. When every enabled
function is non-operational, the queue context banks and the tracker are
gated as well. Gating is not visible at the ports except as latency. A
doorbell write reaches ARVALID of its SQE read within 24 cycles from the
active state and within 40 cycles from the deepest gated state, counted from
the doorbell's W handshake.

11. Resets
==========

11.1 Block reset
----------------

Block reset clears all control state and empties the quarantine of section
9.12. The AXI ports of the PCIe controller must be reset together with the
block, in both directions: no transaction that either side issued before
the reset is answered after it. ``m_axi_rready_o`` and ``m_axi_bready_o``
are low while ``rst_ni`` is low and in the first cycle after it rises.
After ``rst_ni`` rises, each unit initializes its own RAMs, and each
port leaves initialization once the units behind it have done so, in the
cycle listed below. Cycle n is the cycle that ends at the nth rising edge of
``clk_i`` after ``rst_ni`` rises, and each ready is low before its cycle.

.. list-table:: End of initialization
   :header-rows: 1
   :widths: 34 20 22 12 12

   * - Ready
     - Waits for
     - Earliest cycle high
     - Large
     - Small
   * - ``s_axi_awready_o``, ``s_axi_wready_o``, ``s_axi_arready_o``
     - Function register rows
     - ``NUM_FUNC`` + 1
     - 65
     - 17
   * - ``apb_pready_o``
     - Resource maps
     - ``VQ_FLEX`` + 3
     - 515
     - 131
   * - ``be_xfer_ready_o``, ``be_cpl_ready_o``, ``be_abort_ack_ready_o``
     - Every tag
     - ``NUM_TAGS`` + 1
     - 1025
     - 257

An APB access started earlier is held with PREADY low until then. An access
taken before a unit that it needs has initialized waits for that unit, and
no valid output rises before the first access or ``flr_i`` strobe. An
``flr_i`` strobe during initialization starts its FLR at once. Its
whole-function abort can be offered before the back-end readies rise, and
``flr_done_o`` pulses after them.

After block reset every function is disabled, every secondary is offline
with no flexible resources, the primary holds its private resources only, no
primary allocation is pending, and every register has its reset value.

11.2 Function resets
--------------------

The resets of one function are listed below with what they clear and keep.
Other functions run on throughout. Their host slave accesses are not held
by a reset, except MSI-X accesses during the table reset of an FLR and the
pending-bit clear of every reset, for at most the time given in section 4.

.. list-table:: Function resets
   :header-rows: 1
   :widths: 18 22 32 28

   * - Reset
     - Started by
     - Clears
     - Ends with
   * - FLR
     - ``flr_i`` strobe
     - Queues, commands, register BAR (CC, AQA, ASQ, ACQ, CSTS to reset
       values), MSI-X table and pending bits
     - ``flr_done_o`` strobe
   * - Controller reset
     - CC.EN written from 1 to 0
     - Queues, commands, CSTS.RDY, CSTS.CFS, CSTS.SHST, pending bits
     - CSTS.RDY reads 0
   * - Secondary offline
     - ``RSC_OFFLINE``
     - As controller reset
     - ``FW_RSC_STATUS`` done
   * - Shutdown
     - CC.SHN written to 01b or 10b
     - Nothing. Commands are drained.
     - CSTS.SHST reads 10b

A controller reset starts at every CC write that clears CC.EN while it is 1
and the function is not being reset, also after a failed enable and after a
secondary offline, which keeps CC.EN at 1. Every function reset keeps the
function's resources, its online state and its firmware settings. A
controller reset and a secondary offline keep CC, AQA, ASQ, ACQ and the
MSI-X table. A primary FLR applies a pending primary
allocation.

11.3 Quiesce
------------

FLR, controller reset and secondary offline quiesce the function in five
steps.

1. The function is fenced. The arbiter skips it, its doorbells are dropped
   with ``EVT_INVALID_DB_REG``, and no new host read or write is issued for
   it.
2. Every holder lets go of the function's work. Fetches not yet issued give
   back their tag reservations, and SQEs still landing are dropped. Chunks
   finish without DMA and with the error flag. CQEs are dropped, parked CQEs
   are flushed and their tags freed, and vector events are dropped.
   Commands still queued for dispatch are dropped.
3. The back end receives one whole-function abort. Admin commands held by
   firmware are taken back, each with ``EVT_FUNC_RESET``. Their generation
   moves on and their tags are quarantined (section 9.12).
4. The reset waits until the function has no tag, no tag reservation, no
   host transaction in flight and no unacknowledged abort. A quarantined
   tag is not a tag of the function, so the reset does not wait for
   firmware's acknowledgement. It does wait for room in the event FIFO and
   in the mailbox (section 9.12). A command of the function queued for
   dispatch behind a command of another function is dropped when it
   reaches the head of its queue, so the reset also waits while the back
   end takes no command (I/O) or the mailbox is full (admin) with another
   function's command at the head.
5. The function's contexts, ready lists, listed bits, held-aside bits, the
   wake bits of its CQs and pending bits are cleared, the FLR resets the
   registers and MSI-X table, and the fence is dropped.

The fence of step 1 is in force from the second cycle after the cycle of the
``flr_i`` strobe, from the fifth cycle after the last cycle of the
``FW_RSC_GO`` write, and for a CC write no later than the cycle in which its
B response is first offered. The first two are later by the cycles in which
the block is still enabling the function or posting an event of it, and an
``RSC_OFFLINE`` also waits while a pending primary allocation is applied. A
host master request of the function that was first offered before the fence,
or in its first cycle, may still be issued.

CSTS.RDY keeps its value through steps 1 to 4 and reads 0 from the end of
step 5, so a host that waits for CSTS.RDY = 0 after clearing CC.EN sees the
end of the reset.

At the clear of step 5 every ready list of the function is emptied and every
listed bit of its slots is cleared in the same step, so no slot stays linked
after it is reassigned. A host access in the first cycle after the reset ends
sees the state after the reset. A CC write during a reset of the function is
answered at once and applied when the reset ends (section 3.2), so an
enable written during a controller reset takes effect after the reset ends,
with the admin queue registers as they are then. An enable written while a
secondary is offline is ignored, and the secondary becomes ready only at an
enable written while it is online. An FLR that arrives during another reset of the
same function joins it, and ``flr_done_o`` pulses when the joined reset ends
with the registers reset.

11.4 Shutdown
-------------

A write of CC.SHN to 01b or 10b sets CSTS.SHST to 01b at once and stops
fetching for the function. The block waits until every command of the
function has completed, except Asynchronous Event Requests held by firmware,
and every host transaction has ended. It then posts ``EVT_SHUTDOWN``, and
CSTS.SHST becomes 10b when firmware writes ``FW_SHN_ACK`` with the function.
CSTS.RDY stays 1. Normal and abrupt shutdown are handled alike. A controller
reset during a shutdown ends it, and CSTS.SHST returns to 00b when the reset
ends. A shutdown requested while CSTS.RDY is 0 runs the same sequence with
nothing to drain.

11.5 Timeout
------------

When ``FW_TIMEOUT`` is not 0, a command that has not completed
``FW_TIMEOUT`` cycles after its dispatch is reported once with
``EVT_CMD_TIMEOUT``, no later than ``FW_TIMEOUT`` + 2 × ``NUM_TAGS`` cycles
after dispatch while the event FIFO has room. A command that is already
older than a newly written ``FW_TIMEOUT`` is reported within 2 ×
``NUM_TAGS`` cycles of the write, on the same condition. For a command held
by the back end a single-tag abort is sent as well. Asynchronous Event
Requests (admin opcode 0Ch) are never timed out.

11.6 Requests made for a command
--------------------------------

Every firmware request made on behalf of a command carries the tag and its
generation: completions, transfers and queue commands. A request whose tag
and generation no longer name a live command is refused. A command taken back
by a reset is not live from the reclaim on, while its tag is quarantined and
after (section 9.12). A tag that holds no command names no live command
under any generation, also from block reset until a command lands on it.
A command is live for these requests from the cycle in which the PRP
engine takes its context at the landing, which for an admin command is
before its delivery on the mailbox, until the tracker takes its completion, so a request made after the
completion is refused even while the CQE is still being written. A queue
command for a function that is not ready or
is being reset is refused with Invalid Queue Identifier. Single-tag aborts go
only to commands dispatched to the back end. Asynchronous Event Requests are
excluded from the shutdown drain and from the timeout.

12. Errors
==========

The block handles errors as listed below.

.. list-table:: Error handling
   :header-rows: 1
   :widths: 40 60

   * - Error
     - Response
   * - Host memory error on a data read or write, or on a PRP list read
     - Data Transfer Error (SCT 0h, SC 04h), remaining chunks skip DMA with
       the error flag
   * - PRP entry with a bad offset
     - PRP Offset Invalid (SCT 0h, SC 13h)
   * - Host memory error on an SQE fetch
     - CSTS.CFS set, fetching stops, ``EVT_SQE_FETCH_ERROR``
   * - Host memory error on a CQE write
     - CSTS.CFS set, fetching stops, ``EVT_CQE_WRITE_ERROR``
   * - FUSE not 0, PSDT 11b, or PSDT not 00b on an admin command
     - Invalid Field in Command (SCT 0h, SC 02h), not dispatched
   * - SGL fault of an I/O command with PSDT 01b or 10b
     - The status of section 6.5, remaining chunks skip DMA with the error
       flag
   * - Doorbell to a queue not created or beyond the function's queues, or
       to a function not ready
     - Write dropped, ``EVT_INVALID_DB_REG``
   * - Doorbell value out of range or partial strobes
     - Write dropped, ``EVT_INVALID_DB_VALUE``
   * - Command past the timeout
     - ``EVT_CMD_TIMEOUT``, and a single-tag abort for a back-end command
   * - Back-end completion for a tag the back end does not hold
     - Dropped, ``EVT_STRAY_CPL``, assertion
   * - Back-end transfer request for a tag the back end does not hold
     - No data moved, Transfer done with the error flag, place released,
       ``EVT_STRAY_CPL`` with info bit 15 unless the event FIFO is full,
       simulation warning
   * - Undefined host BAR offset or function
     - Read 0, write dropped, OKAY
   * - Undefined APB address or bad APB access
     - PSLVERR

13. Collisions
==============

Requests that can meet on one function, slot, tag or vector in one cycle or
one pipeline window have the outcomes below. Where the table says the order
is free, either order is correct and the testbench must accept both.

.. list-table:: Collisions
   :header-rows: 1
   :widths: 32 68

   * - Requests
     - Outcome
   * - Doorbell and FLR of its function
     - A doorbell processed before the fence acts normally and its commands
       are cleaned up by the reset. One after the fence is dropped with
       ``EVT_INVALID_DB_REG``. The order is free, and after ``flr_done_o``
       nothing of the doorbell remains.
   * - Doorbell and CC.EN 1 to 0
     - As doorbell and FLR. After CSTS.RDY reads 0 nothing of the doorbell
       remains.
   * - SQ tail doorbell and the grant of the SQ's last entries
     - The arbiter alone owns tail, fetch head and the listed bit, with
       same-slot forwarding. The SQ ends listed exactly when entries remain,
       and no entry is lost or fetched twice.
   * - Two doorbells to one SQ back to back
     - Both take effect in order, the later tail wins, and the SQ is linked
       at most once.
   * - CQ head doorbell and a CQE being parked on that CQ
     - The completion engine alone writes head, tail and phase and does the
       full test, parking and release in one pipeline with same-CQ
       forwarding. A CQE tested after the head update sees the space, and a
       CQE parked before it is released by it. No CQE stays parked while its
       CQ has space.
   * - Two CQEs to one CQ back to back
     - Written in order with consecutive tail values and correct phase.
   * - CQE that brings a CQ's charge below its cap and a turn of an SQ of
       that CQ
     - A turn that reads a room of 0 holds the SQ aside, and the change of
       room that follows wakes the CQ. The wake sees the hold, so an SQ stays
       held aside with its CQ below the cap only until that wake is served
       (section 6.3).
   * - Grant of an SQ and a CQE of its CQ handed to the write or dropped
       in the same cycle
     - The charge takes both. A grant is never larger than the room it was
       decided on, and a CQE that leaves can only add room, so the charge
       stays at or below the cap in force (section 6.3).
   * - Two grants of SQs of one CQ in quick succession
     - The second grant is decided on a room that includes the charge of
       the first, so together they never pass the cap.
   * - Reservations given back and a grant for one CQ in the same cycle
     - The charge takes both.
   * - SQ deletion and the SQ held aside by the parking cap
     - The SQ is on no ready list, so the deletion sees it leave at once. A
       wake of its CQ that reaches the slot afterwards finds it no longer
       held and passes it by.
   * - ``FW_PARK_CAP`` or ``FW_TAG_LIMIT`` apply and a CQ of the function
     - The walk applies the new cap in force to the charge as it stands. A
       charge change on that CQ before the walk reaches it is decided with
       the new cap already, because the cap in force is stored at the apply.
       A grant decided before then uses the room under the old cap.
   * - RSC_SET_COUNT and RSC_ONLINE
     - Resource commands run one at a time, in the order firmware starts
       them.
   * - Resource change and a host access to the function's MSI-X BAR
     - The order is free, and both complete. An access to a vector that the
       change adds or removes finds it either valid or not valid (section 4).
       A new vector is valid once its entry has been initialized, and it
       then reads masked with address and data 0.
   * - MSI-X entry unmask and a vector event
     - Exactly one message for the event, sent either directly or from the
       pending bit at the unmask.
   * - Function Mask or MSI-X Enable change and a vector event
     - An event seen while masked sets the pending bit, and the message
       follows the unmask. An event in the cycle of the change produces
       exactly one message once the function is unmasked.
   * - Abort and completion of the same tag
     - The back end may complete the tag in the cycle the abort is issued.
       The completion counts, the acknowledgement follows it, and the tag is
       freed only after both its CQE's B response and the acknowledgement.
   * - Firmware completion and reset reclaim of the same tag
     - A completion taken before the reclaim is dropped with the function's
       CQEs. One taken after it fails the generation check. No CQE reaches
       the host either way.
   * - Firmware transfer or queue command and reset reclaim
     - The request is refused if its check comes after the reclaim. A queue
       command that passed before the reclaim reaches the queue contexts
       while the function is fenced or not ready, and is refused, or is
       undone by the clear of step 5.
   * - Fence and an admin command already offered on the mailbox
     - The command stays offered until the mailbox takes it, as the
       handshake requires, and firmware receives it. The sweep then takes it
       back with ``EVT_FUNC_RESET`` and quarantines its tag. Before the
       reclaim a transfer does no DMA and ends with error set, a queue
       command is refused because the function is fenced, and a completion
       is taken with its CQE dropped, after which the sweep has nothing to
       take back and posts no event. From the reclaim on each request is
       refused as in section 9.12.
   * - ``FW_EVT_ACK`` and the free of the same quarantined tag
     - The order is free. The tag reaches the free list once both have
       happened.
   * - Back-end completion and a transfer request of the same tag offered
       together
     - Either may be accepted first. The request is counted first, and the
       CQE waits for its Transfer done.
   * - APB setting and host writes to one function's state
     - The order is free. Settings are kept across resets, and a queue
       command for a fenced function is refused.
   * - Queue deletion and a doorbell to that queue
     - A doorbell before the deletion's context change updates a queue that
       is then discarded. One after it is dropped with
       ``EVT_INVALID_DB_REG``.
   * - Queue creation and a doorbell to that queue
     - The doorbell path holds doorbells while a queue command changes the
       contexts. A doorbell that reaches the queue contexts before the
       creation starts is dropped with ``EVT_INVALID_DB_REG``. One that
       arrives while the creation runs waits and then updates the new
       queue.
   * - Queue creation and an FLR
     - No queue created for the function survives the FLR.
   * - Timeout and completion of the same tag
     - The order is free. ``EVT_CMD_TIMEOUT`` and an abort may follow a
       completion that arrived in the same window, and the command still
       completes once.
   * - Timeout and function reset
     - Timeout events of the function may still be posted during the
       quiesce. Firmware must accept an event for a tag that is gone.
   * - FLR during a controller reset or shutdown of the same function
     - The FLR joins the running reset, and ``flr_done_o`` pulses when it
       ends.
   * - CC.EN 1 to 0 during a shutdown
     - The controller reset takes over and CSTS.SHST returns to 00b.
   * - ``RSC_PRIMARY_SET`` and a primary FLR
     - A set that ends before the FLR's apply step is applied by that FLR,
       and a later one waits for the next FLR.
   * - ``RSC_PRIMARY_RESTORE`` and the primary's first enable
     - A restore that ends before CSTS.RDY of the primary first reads 1 is
       applied, and later ones are refused with ``RSC_ERR_SEQUENCE``.
   * - Tag freed and a gen check of that tag
     - The generation moves in the cycle the tag is freed, and a check in the
       same cycle or later fails.
   * - Vector event and a reset of the function
     - The event is dropped and its pending bit cleared.

14. Targets
===========

The requirement figures are measured on the large build by top-level tests
that print their figure. The table below names each with the make target
that runs it. Measured values are recorded in the README from those runs.

.. list-table:: Targets
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Figure
     - Measured by
   * - Bandwidth, 64 functions, one queue each at depth 32 of 4 KiB reads,
       384-cycle host latency, ideal back end
     - At least 20 bytes per cycle written to the host
     - ``make test``, top_perf_bw
   * - Command rate, same set-up with 512-byte reads
     - One command completed every 64 cycles
     - ``make test``, top_perf_rate
   * - Wake latency, doorbell to first SQE read request
     - 24 cycles active, 40 from the deepest state
     - ``make test``, top_wake and top_wake_deep
   * - Idle gating, every controller enabled and 2,000 idle cycles
     - At least 95% of flop bits of fetch, PRP, data mover and completion
       units behind a disabled enable
     - ``make test``, top_idle_gating
   * - Fairness, eight saturating VFs weighted 1 to 8
     - Each within 10% of its weighted share of commands
     - ``make test``, top_fairness
   * - Parking cap, one uncapped I/O SQ beside 15 SQs of its function whose
       shared CQ is stuck at its cap
     - The uncapped SQ keeps at least half of the command rate it has alone
     - ``make test``, top_park_cap_rate
   * - Fetch isolation, VFs 1 to 8 each with one I/O SQ of 512-byte reads
       at depth 16, one SQE read of VF 1 held by the host for 8,000 cycles,
       reset value of ``FW_SLOT_LIMIT``
     - Each of VFs 2 to 8 keeps at least half of its command rate without
       the hold
     - ``make test``, top_iso_fetch
   * - Data read isolation, VFs 1 to 8 each with one I/O SQ of 4 KiB writes
       at depth 16, one data read of VF 1 held by the host for 8,000 cycles,
       reset value of ``FW_SLOT_LIMIT``
     - Each of VFs 2 to 8 keeps at least half of its command rate without
       the hold
     - ``make test``, top_iso_data
   * - SGL bandwidth, the bandwidth set-up with every command's SGL1 a Last
       Segment descriptor naming a segment of two 2 KiB data blocks, the
       segment qword but not 16-byte aligned and the blocks not 4 KiB
       aligned
     - At least 20 bytes per cycle written to the host
     - ``make test``, top_sgl_perf_bw
   * - SGL command rate, the command rate set-up with SGL1 a data block
     - One command completed every 64 cycles
     - ``make test``, top_sgl_perf_rate
   * - SGL isolation, VFs 1 to 8 each with one I/O SQ at depth 16 of 4 KiB
       commands, reset value of ``FW_SLOT_LIMIT``, the back end of VF 1
       posting every chunk its room bit allows: VF 1's descriptor read held
       8,000 cycles (reads, SGL1 a Last Segment); VF 1's PRP list read held
       8,000 cycles (reads, PRP lists, VF 1 with 12 KiB reads, which need
       a list); more of VF 1's data reads held than
       its read limit (writes, data blocks of 4 KiB)
     - Each of VFs 2 to 8 keeps at least half of its command rate without
       the hold, in each of the three
     - ``make test``, top_sgl_iso_desc, top_sgl_iso_list and
       top_sgl_iso_data
   * - Transfers to the host beside held data reads, VF 1 alone with one
       I/O SQ of 4 KiB writes at depth 3 and one of 4 KiB reads at depth 4,
       512-byte chunks, reset value of ``FW_SLOT_LIMIT``, every data read of
       VF 1 held for 8,000 cycles once its 24 read slots are taken (SGL1 a
       data block or a Last Segment of two 2 KiB blocks, or one PRP)
     - VF 1 keeps at least half of its read command rate without the hold
     - ``make test``, top_sgl_iso_mixed and top_iso_mixed
   * - Clock
     - 384 MHz (2.6 ns) at the ASAP7 slow corner
     - ``make synth``

In the isolation set-ups the host answers every read that is not held after
20 to 60 cycles, drawn at random for each read.
