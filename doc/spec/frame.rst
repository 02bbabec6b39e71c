Frames and frame control
========================

A PPDU is the preamble, one FC symbol and zero or more payload symbols. The
FC symbol carries a 16-octet FC block: 104 field bits followed by their
CRC-24, coded at rate 1/2 and spread over every used carrier by the FC
diversity copier (see the coding chapter). The FC is never scrambled. Payload
symbols carry PBs coded as the FC names them.

Frame types
-----------

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Code
     - Type
     - Payload
   * - 0
     - Data
     - 1 to 32 PBs of 136 or 520 octets, with a tone map or a ROBO mode
   * - 1
     - SACK
     - None. Sent by the block itself, RIFS after a data frame that asked
       for a response.
   * - 2
     - Sound
     - 1 to 32 payload symbols of PN fill only. Every used carrier is
       unloaded, so the receiver knows every transmitted point.
   * - 3
     - Beacon
     - PBs as for data, normally one 136-octet PB in MINI-ROBO, sent in a
       beacon region without contention

FC fields
---------

Bit n of the FC block is bit n mod 8 of octet n div 8, and goes on air n-th.
Multi-bit fields are little-endian (their bit 0 is the lowest-numbered FC
bit).

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - FC bits
     - Field
     - Meaning
   * - 1:0
     - Frame type
     - As above
   * - 3:2
     - PB size
     - 0 none, 1 136 octets, 2 520 octets
   * - 5:4
     - Code rate
     - 0 1/2, 1 16/21, 2 8/9. ROBO frames and the FC are always 1/2.
   * - 7:6
     - ROBO mode
     - 0 off, 1 MINI-ROBO (136 octets, 5 copies), 2 ROBO (520, 4 copies),
       3 HS-ROBO (520, 2 copies)
   * - 11:8
     - Tone map
     - Logical map number. A ROBO frame carries the map number that the
       descriptor selects, which the receiver ignores.
   * - 17:12
     - PB count
     - 0 to 32
   * - 29:18
     - Symbol count
     - Payload symbols that follow the FC symbol
   * - 42:30
     - GI
     - Guard interval of the payload symbols in samples
   * - 43
     - Response
     - The sender expects a SACK
   * - 44
     - Band
     - 0 for 1.8 to 30 MHz, 1 for 1.8 to 50 MHz
   * - 47:45
     - Reserved
     - 0 when sent, ignored when received
   * - 55:48
     - Frame ID
     - The sender's frame tag. In a SACK, the ID of the frame acknowledged.
   * - 63:56
     - Source
     - Sender's station number (``STATION``)
   * - 71:64
     - Destination
     - Receiver's station number
   * - 103:72
     - Host field
     - Data and beacon frames: the descriptor's host field. SACK: the PB
       results, bit 72 + i for PB i, 1 meaning received.
   * - 127:104
     - CRC-24
     - Checksum of bits 0 to 103 as the coding chapter defines

For a sound frame the PB size, rate, ROBO mode and PB count are 0, and the
tone map field holds the map whose mask and band the symbols use. A SACK
carries 0 in every field except the type, band (the committed band), frame ID,
source, destination and host field.

Frame length
------------

The transmitter sizes a frame just before it starts. Let C be the coded bits
of one PB (the coding chapter gives C for every size and rate, and for ROBO
the bits of all copies), n the PB count and B the coded
bits per payload symbol (the tone map's total, or twice the used carriers for
ROBO). The symbol count is the least S with S x B >= n x C. It is computed by
a sequential divider. A sound frame takes its symbol count from the
descriptor.

The frame's air time in samples is the preamble length of the symbol chapter,
plus 4,096 + ``ROBO_GI`` for the FC symbol, plus S x (4,096 + GI) for the
payload symbols, plus the tail of the last symbol. When the frame expects a
response, the checked air time also includes ``RIFS`` and the SACK (preamble
and FC symbol). Air time in cycles is four times the air time in samples.

Receiver rules
--------------

- A received FC whose checksum fails is reported in a one-word FC record
  when the FC record queue has room for it, no payload is decoded, the
  receiver returns to preamble search, and the channel-access engine waits
  ``EIFS`` before contending.
- A received FC that passes is reported with its fields. A data or beacon
  frame is admitted when the status FIFO has room for all of its PBs and the
  FC record queue has room for its record, and every admitted PB then gets
  exactly one status record. A frame that is not admitted is counted in
  ``MISSED_COUNT`` and its payload is ignored, but its length still holds the
  medium busy.
- The receiver decodes the payload with its own tone map of the number in the
  FC. If that map yields fewer coded bits than the frame's PBs need, the PBs
  that cannot be completed by the last symbol get the result "short".
  Surplus bits are discarded.
- A SACK addressed to this station whose frame ID matches the frame awaiting
  a response completes that frame's TX status.
- A PB counts as received in the SACK only if its checksum passed and its
  whole body was stored for the host. A dropped PB counts as not received,
  so the sender sends it again.
