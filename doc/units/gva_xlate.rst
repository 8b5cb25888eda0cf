gva_xlate
=========

The translation unit checks and translates the requests of one side. It is a fixed pipeline of two registers that holds on backpressure, so every beat leaves exactly 2 cycles after it enters when the output is free. Only the sop beat of a memory request with verdict ``FORWARD`` in windows 1, 2 or 4 is changed. Every other beat and descriptor passes unchanged, which keeps the parser's own verdicts.

Structure
---------

In the input cycle the address is read from the header of the sop beat and the segment index (``offset[n-2:n-7]`` for a window of ``2^n`` bytes) is found. The segment base is read from a ``fakeregfile_64x64`` register file of 64 x 52 bits, and the segment control (valid, sealed, read enable, write enable, context) of the same segment, or of the aperture segment in the upper half, from the word file described below. In the first stage the base, the segment control, the requester table and the window settings are combined into the verdict, the translated address and the other fields, which are registered in the second stage. When a table read takes the RAM ports while the first stage stalls on a LUT request, the first stage reads its base and control again in the next cycle without a table read, and it moves on only with fresh RAM outputs. This costs a cycle only when the stall ends right behind such a read.

The first stage registers the beat, and with the sop beat only the fields that the parser sets (kind, BAR, window, verdict and posted number) and the segment offset. It reads the requester ID and the address from the registered sop beat itself. The direct windows and the LUT segment share one mask, built from the size of the window that the request hit, and one base multiplexer.

The word file is a 128 x 19-bit register file, which the RAM wrapper builds from two ``fakeregfile_64x64``. Its lower half holds the segment control words and its upper half a copy of the requester words, so every table read is answered from a RAM. A reset flop per entry records that the entry has been written since reset. It is read with the RAM, and an entry whose flag is clear reads as zero, so a segment that was never written refuses traffic after reset. The 32 requester entries need a parallel compare, so they also stay in reset flops, which are read by the requester check only. Each entry keeps the requester ID and its read and write enables, each already ANDed with the valid bit when the entry is written, so the compare needs no valid bit.

The stage registers and every requester entry are clocked through ``gva_clock_gate``, because an ASAP7 flop has no enable. Each requester entry has its own gate, which opens only when the table port writes that entry.

The output fields are loaded with the sop beat only and hold for every later beat of the TLP. The parser reads them at eop (for markers, register requests and UR completions) and keeps no copy of its own, so you must keep this property if you change the second stage.

.. list-table:: Output fields, valid with sop and held for the TLP
   :header-rows: 1

   * - Port
     - Contents
   * - ``xlt_rxp_beat``
     - the beat, unchanged
   * - ``xlt_rxp_kind``, ``xlt_rxp_bar``, ``xlt_rxp_pnum``
     - as set by the parser
   * - ``xlt_rxp_window``, ``xlt_rxp_verdict``
     - as set by the parser, or as the checks below change them
   * - ``xlt_rxp_address``
     - the translated address, or the address of the header when the TLP is not translated
   * - ``xlt_rxp_segment``, ``xlt_rxp_sealed``, ``xlt_rxp_context``, ``xlt_rxp_record_index``
     - as in the descriptor table below
   * - ``xlt_rxp_internal``
     - as set by the parser on ``rxp_xlt_internal`` (copy engine request)

The table gives the largest register groups of one instance in the whole-design netlist (``make synth``) before and after the change.

.. list-table:: Register groups of one instance, in flip-flops
   :header-rows: 1

   * - Group
     - Before
     - After
   * - requester entries
     - 608
     - 576
   * - second stage descriptor (``xlt_rxp_desc``, now separate fields)
     - 179
     - 130
   * - second stage beat
     - 131
     - 131
   * - first stage beat
     - 131
     - 131
   * - first stage header (``x1_header_q``)
     - 114
     - 0
   * - segment and requester written flags
     - 96
     - 96
   * - whole instance, unit synthesized alone
     - 1,320
     - 1,128

Synthesized alone (``bash tools/synth.sh build/synth "gva_xlate rtl/xlate/gva_xlate.f"``), the unit has 3,554 cells and meets 1,876 ps with 55 ps to spare, against 4,311 cells before.

Checks
------

The checks are made in the order of the verdict table:

.. list-table::
   :header-rows: 1

   * - Check
     - Verdict
   * - window disabled, upper half of the LUT window on side E, read of the metadata aperture
     - ``WINDOW_MISS``
   * - requester not admitted while the check is enabled
     - ``REQUESTER_DENIED``
   * - write to the metadata aperture on side H
     - ``METADATA``
   * - segment not valid
     - ``SEGMENT_MISS``
   * - read or write enable of the segment clear
     - ``ACCESS_DENIED``
   * - sealed segment
     - ``SEALED``
   * - plain segment, copy engine request
     - ``NOT_SEALED``

A copy engine request (``rxp_xlt_internal`` set) always arrives as a LUT window hit. It skips the requester check, and the upper half of the window gives ``WINDOW_MISS`` on both sides. A plain segment refuses it with ``NOT_SEALED``, so it passes only as ``SEALED``. Direct windows are never used by engine requests. The flag is registered with the other sop fields of both stages, and the latency and rate are unchanged.

The bus master enable of the other side is checked by the parser, which has that side's status.

Descriptor fields
-----------------

.. list-table::
   :header-rows: 1

   * - Field
     - Direct window
     - LUT segment
     - Metadata aperture
   * - ``hdr.address``
     - ``(base & ~(size-1)) | offset``
     - ``(segment base & ~(segment size-1)) | (offset & (segment size-1))``
     - unchanged
   * - ``window``
     - unchanged
     - ``WIN_LUT``
     - ``WIN_META``
   * - ``segment``, ``context_id``, ``sealed``
     - zero
     - the segment's
     - the segment that holds the first record
   * - ``record_index``
     - zero
     - offset in the lower half divided by ``RECORD_BYTES``
     - offset in the upper half divided by 32

The record size comes from the parameter ``RECORD_BYTES`` (256 in the product, 64 at the formal
sizes), which gva_bridge passes down, and the division is a shift by its base-2 logarithm. A
segment's metadata takes 32 bytes per record, so the aperture segment of a metadata piece is
``offset[n-2-k:n-7-k]`` with ``k = log2(RECORD_BYTES / 32)``, which is 3 in the product and 1 at
the formal sizes. Elaboration stops on a record size that is not a power of two from 64 to 256.

The testbench ``tb_gva_xlate_aperture`` drives the unit of side H alone, with a different control
word in every segment, and checks the segment, context, sealed bit, verdict and record index of
the data and metadata of the first, second and last record of every segment and of the records on
each side of 24 aperture block boundaries, in LUT windows of 2^19, 2^22 and 2^30 bytes. The
expected segment is the record's offset in the lower half shifted down by ``n - 7``. It runs at
256-byte records (``xlate_aperture``) and at 64-byte records (``xlate_aperture_formal``).

The descriptor has no field for the metadata address on side E. The sealed path forms it from the metadata base and ``record_index`` times 32, which needs no adder because the base is aligned to the region.

Table and view ports
--------------------

A table access is taken in the cycle it is offered, and a read is answered one cycle later with ``rsp_valid``. Every table read takes the RAM read ports ahead of a lookup, and the parser's sop beat of a LUT request waits for that one cycle. A control write reaches a lookup whose RAM read is in a later cycle. The view port is read-only and waits while the table port reads in the same cycle, because both ports share the RAM read ports. View writes are ignored. The read data outputs of both ports carry the same RAM outputs, so they are only meaningful with their own ``rsp_valid``.

.. list-table:: Table words
   :header-rows: 1

   * - Table
     - Bits
   * - ``TABLE_SEGMENT_CTL``
     - [0] valid, [1] sealed, [2] read enable, [3] write enable, [11:8] context
   * - ``TABLE_SEGMENT_BASE_LO``
     - [31:12] base bits 31:12, [11:0] zero
   * - ``TABLE_SEGMENT_BASE_HI``
     - base bits 63:32
   * - ``TABLE_REQUESTER``
     - [15:0] requester ID, [16] valid, [17] read enable, [18] write enable (index 0 to 31)

A write of ``SEGMENT_BASE_LO`` is held in one staging register, and the next write of ``SEGMENT_BASE_HI`` stores the staged low half with the new high half into the segment that the HI write names. You must therefore write LO and then HI of the same segment. A read of ``SEGMENT_BASE_LO`` returns the stored base, not the staged value.
