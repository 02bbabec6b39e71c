Receive back end
================

The receive back end (``nks_rx_back``) sits behind the turbo decoder. It
descrambles and checks every hard-decision stream the decoder sends and answers
each with a verdict, which the decoder uses to stop early. When a block ends it
turns the final decisions into what the host sees: an FC record on the RX FC
stream, or a PB body and a status beat on the RX PB stream. It parses each
FC, admits or refuses the frame, broadcasts the frame-info token to the
receive units, and asks the transmit bit path to re-encode the FC for the
channel estimator.

The decoder never waits for the back end, so every input is valid-only. The
back end holds at most one block in progress. The decoder sends a block's done
token before the first hard-decision word of the next block, and the back end
relies on that order.

Checking a hard-decision stream
-------------------------------

After each natural-order half-iteration the decoder sends the block's
information bits as 32-bit words, bit 0 of word 0 being block bit 0, with
``last`` on the final word and the token ``nks_pkg::hd_tok_t``. A PB stream is
34 words (136 octets) or 130 words (520 octets), and an FC stream is 4 words.

For a PB, the back end descrambles the stream with the coding chapter's
scrambler, restarted at all ones at the first word of every stream, 32 bits a
cycle. It runs the CRC-32 of the coding chapter over the first 33 or 129
descrambled words and compares the complemented register ``c`` with the last
word, whose bit ``m`` must equal ``c[31-m]``. For an FC, nothing is
descrambled, the CRC-24 runs over block bits 0 to 103, and bits 104 + ``m`` must
equal ``c[23-m]``.

Every stream gets one verdict (``verdict_valid`` for one cycle, with
``verdict_pass``), three cycles after its ``last`` word, within the decoder's
limit of 16 cycles. Verdicts come in stream order.

The decoder's done token (``nks_pkg::dec_tok_t``) ends the block. The last
stream before it is the block's output, and its verdict is the block's result.
A PB token with ``fail`` set comes with no stream at all. It is a PB the frame
could not fill.

FC parsing and admission
------------------------

When an FC block ends, the back end takes its last stream's 128 bits and
checks the fields. The field layout is the frame chapter's.

An FC that failed its checksum is reported on the RX FC stream as a one-word
record, counted in ``FC_FAIL_COUNT``, and broadcast as a frame-info token with
``fc_fail`` = 1 and the frame ID from the decoder's token. Sync returns to
preamble search and the channel-access engine waits ``EIFS`` on that token.

An FC that passed is admitted when the status FIFO has room for every PB it
announces:

    ``occupancy + reserved + pb_count <= status_fifo_depth``

``status_fifo_depth`` is 32 records.
``occupancy`` is the number of records whose status beat the host has not yet
taken, and ``reserved`` is the number of records still owed to frames already
admitted. An admitted frame adds its ``pb_count`` to ``reserved``, and every
record written takes one off. A frame that is not admitted is counted in
``MISSED_COUNT`` and broadcast with ``refused`` = 1, so the demapper ignores its
payload and no PB of it is ever decoded. A frame with no PBs (a SACK or sound
frame) needs no room and is admitted unless its fields cannot be decoded.

A data or beacon frame whose fields cannot be decoded (PB size 0 or 3 with
``pb_count`` above 0, rate 3, or ``pb_count`` above 32) is refused as well, but
not counted as missed. Its FC record still shows the fields.

Every FC also needs room in the record queue for its record, which is 5 words
when the checksum passed and 1 word when it failed. The room is checked when
the frame-info token is formed. Until the record is written only the host
moves the queue, and it can only make room. An FC that finds less room gets no
record and is counted in ``MISSED_COUNT``. If it passed, its frame is refused
whatever its status room and fields, so no PB packet of it reaches the host
without its record. A failed FC keeps its token and its count in
``FC_FAIL_COUNT``.

Frame-info token
----------------

For every FC the back end broadcasts one ``nks_pkg::frame_tok_t`` (a single
cycle of ``frame_valid``) to sync, the channel estimator, the demapper, the
decoder, the tone-map estimator, the channel-access engine and the host. The
104 field bits go with it on ``frame_fc``, for the channel-access engine's SACK
handling.

================== ===========================================================
Token field        Value
================== ===========================================================
``frame_id``       the decoder token's frame ID (the ID sync gave the frame)
``frame_type``     FC bits 1:0
``pb_size``        FC bits 3:2, or the ROBO mode's size
``rate``           FC bits 5:4, or 1/2 in a ROBO frame
``robo``           FC bits 7:6
``band``           FC bit 44
``map_slot``       physical slot of the FC's tone map, from the host
``gi``             FC bits 42:30
``pb_count``       FC bits 17:12 (0 when ``fc_fail``)
``sym_count``      FC bits 29:18
``bits_per_sym``   the map's coded bits per payload symbol, twice the used
                   carriers for ROBO, 0 unless a data or beacon frame
``used_carriers``  used carriers of the committed mask and band, from the host
``iter_limit``     ``RX_CFG[4:0]``, captured here
``resp_req``       FC bit 43
``discard``        0
``fc_gi``          0, the field is used on the transmit side only
``fc_fail``        the FC failed its checksum, and every other field is 0
``refused``        the frame was not admitted
================== ===========================================================

The slot, the map's totals and the used-carrier count come from the host
through a map query: the back end presents the logical map number with
``map_query_req.valid`` and waits for ``map_query_rsp.valid``. The host counts
the frame as in flight from the query, so no commit can come between the query
and the token. The query is made for every FC that passed.

FC re-encode
------------

For every FC that passed, the back end offers the transmit bit path one
``nks_pkg::fc_reencode_req_t``: the 128 received bits, the frame ID and the used
carriers. It is held until taken. A second FC cannot pass while the first
request is still waiting, because the estimator needs the first reference
before the next frame can start.

Status records
--------------

Every PB of an admitted frame gets exactly one status record when its done
token arrives:

============= ================================================================
Result        When
============= ================================================================
pass          the last stream passed and its whole body is in the body buffer
fail          the last stream failed and its whole body is in the body buffer
dropped       the body buffer had no free slot for the PB's last stream
short         the done token has ``fail`` set (the frame ended first)
============= ================================================================

The record's fields and the status beat's bit layout are those of the RX PB
stream in the interface chapter. Its frame ID is the frame ID field of the
frame's FC (bits 55:48). The back end keeps that field for the last four
admitted frames with PBs, indexed by the low two bits of the receiver's own
frame ID, and reads it back when each PB's done token arrives. Iterations are the done token's, and 0 for
dropped and short PBs. The mean LLR magnitude is the done token's, and 0 for
short PBs.

The same record goes to the channel-access engine on ``sack_valid`` and
``sack_status`` one cycle after it is written, except that its frame ID there is
the receiver's own frame ID, which the engine matches against the frame-info
token. A PB counts as received in the SACK
only if its result is pass, so a dropped PB is reported as not received and the
sender repeats it.

Body buffer
-----------

The body buffer holds ``body_buffer_pbs`` bodies (4 in the shipped
configuration) of up to 129 words each, in one RAM with one read and one write
port. A slot is taken at the first word of a PB stream when the PB has no slot
yet, and the stream's first 33 or 129 descrambled words are written into it.
Later streams of the same PB overwrite the same slot. The slot is freed when
the host takes the record's status beat.

If no slot is free when a stream starts, that stream is not stored, and the
next stream of the PB tries again. A PB whose last stream was not stored is
dropped, counted in ``DROPPED_COUNT``, and its record goes out without a
body. A host that stalls the RX PB stream therefore loses bodies but never
records, and the receive path never waits for it.

RX PB stream
------------

Records leave the status FIFO in the order they were written, which is frame
order and PB order. For a record with a body, the body's 33 or 129 words go
first with ``tuser`` = 0, then the status beat with ``tuser`` = 1 and
``tlast`` = 1. A record without a body is the status beat alone. The body is
the descrambled decisions without the CRC-32, octet 0 in ``tdata[7:0]``.

RX FC stream
------------

Each FC that finds room gives one record, written into a record queue of 16
words that the host unit merges with its TX status records:

- word 0: kind 1, checksum passed in bit 4, admitted in bit 5 (set for every
  frame that passed and was not refused), missed in bit 6;
- words 1 to 4, only when the checksum passed: the 13 field octets, octet 0 in
  word 1 bits 7:0, the top three octets of word 4 zero.

``tlast`` marks the record's last word. Three full records fit, so only a
host that leaves the stream alone for three frames or more makes frames
missed.

Ports
-----

The module has the parameter ``CFG`` and type parameters for the tokens, the
stream structs and the map query, with the ``nks_pkg`` defaults.

==================== ====== ====================== ===========================
Port                 Dir    Type                   Use
==================== ====== ====================== ===========================
``clk``              in     logic                  400 MHz clock
``rst_n``            in     logic                  asynchronous reset, active
                                                   low
``hd_valid``         in     logic                  hard-decision word
``hd_data``          in     32 bits                block bits 32w to 32w+31
``hd_last``          in     logic                  last word of the stream
``hd_tok``           in     ``hd_tok_t``           stream token
``verdict_valid``    out    logic                  one verdict per stream
``verdict_pass``     out    logic                  the stream's checksum passed
``done_valid``       in     logic                  block ended
``done_tok``         in     ``dec_tok_t``          its result token
``rx_iter_limit``    in     5 bits                 ``RX_CFG[4:0]``
``map_query_req``    out    ``map_query_req_t``    logical map number
``map_query_rsp``    in     ``map_query_rsp_t``    slot and totals
``frame_valid``      out    logic                  frame-info token (pulse)
``frame_tok``        out    ``frame_tok_t``        frame information
``frame_fc``         out    104 bits               FC field bits
``reenc_valid``      out    logic                  re-encode request offered
``reenc_ready``      in     logic                  re-encode request taken
``reenc_req``        out    ``fc_reencode_req_t``  block, frame ID and ``U``
``sack_valid``       out    logic                  record written (pulse)
``sack_status``      out    ``pb_status_t``        the record
``m_axis_rxpb_req``  out    ``axis_req_t``         RX PB stream
``m_axis_rxpb_rsp``  in     ``axis_rsp_t``         its ``tready``
``m_axis_rxfc_req``  out    ``axis_req_t``         FC records
``m_axis_rxfc_rsp``  in     ``axis_rsp_t``         its ``tready``
``missed``           out    logic                  frame missed (pulse)
``dropped``          out    logic                  PB body dropped (pulse)
``fc_failed``        out    logic                  FC checksum failed (pulse)
==================== ====== ====================== ===========================

Timing
------

A verdict comes three cycles after the stream's last word. A PB's record enters
the status FIFO in the cycle of its done token, and ``sack_valid`` follows one
cycle later. The record's body then leaves at one word a cycle once the records
ahead of it are out, with one idle cycle between packets.

The latency budget allows the back end 300 cycles from the last PB's done token
to its status beat. With 520-octet PBs no closer than 600 cycles and a host that
takes every beat, ``make test-rx_back_latency`` measured at most 133 cycles.

Reset
-----

``rst_n`` empties the status FIFO, the body buffer, the record queue and the
reservation count, and drops the block in progress and any pending re-encode
request. While it is asserted every valid output is low, and the decoder's
inputs are ignored. From the first cycle after it the back end accepts streams
and done tokens. A frame that was being received when the reset came gets no
records, as the interface chapter states.
