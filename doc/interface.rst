Kitale-D2D interface specification
==================================

Kitale-D2D joins two dies over 16 data lanes and 2 spare lanes per direction, each carrying 32 bits per
cycle of one 480 MHz clock. The far end is always another ``kd_adapter``. Traffic moves in 256-byte flits
protected by a Reed-Solomon code chosen at run time, a CRC-32 and go-back-N replay. The adapter carries an
AXI4 subordinate and manager pair, four AXI4-Stream channels on one port, and a low-latency (LL) message
class that is delivered before its flit is checked.

This document is what verification works from. Everything seen at the ports and registers is given here,
together with the flit format that both ends must agree on. The AXI message formats on the link are in
``messages.rst`` and the sideband, training and link state details in ``link.rst``.

Clock and reset
---------------

Every port, the PHY interface and APB run on ``i_clk``. ``i_rst_n`` is a synchronous active-low reset of
the whole adapter. The PHY delivers receive data already retimed to ``i_clk``, so the block has no clock
crossing.

- While ``i_rst_n`` is low, and in the first cycle after it rises, every ready and valid output is low. No
  port accepts a transfer while the logic behind it is in reset.
- From the second cycle after reset, APB accesses complete normally, and AXI requests are accepted and
  answered with SLVERR because the link is down. Stream input is accepted and discarded, and LL input is
  held off (``o_ll_ready`` low) until the link is up.
- ``i_rst_n`` is also the reset (ARESETn) of the AXI4 and AXI4-Stream ports, as those protocols have one
  reset per interface. The local AXI manager, the memory on the manager port and the stream neighbours are
  therefore reset with the adapter. A reset of the adapter alone forgets every open AXI and stream
  transfer. For example, a late R beat from a memory that was not reset leaves the manager port unable to
  take requests after the next link-up.
- A reset of one adapter alone looks to the other like a peer restart: the sideband of the reset adapter
  goes quiet and then starts a new bring-up, and the other adapter takes its link down (see link-down
  below) before training again.
- After reset the link stays down until firmware sets ``CTRL.LINK_EN``.

Ports
-----

Names follow the house convention: ``i_`` inputs, ``o_`` outputs. AXI and AXI4-Stream signals keep their
standard meaning.

.. list-table:: Clock, reset, straps and status
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``i_clk``
     - 1
     - 480 MHz clock
   * - ``i_rst_n``
     - 1
     - synchronous active-low reset
   * - ``i_leader``
     - 1
     - strap: this adapter wins a mode-switch tie; exactly one of the two adapters has it set
   * - ``o_irq``
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)`` of the previous cycle, for every bit
   * - ``o_link_up``
     - 1
     - the link is up and flits flow
   * - ``o_tx_flit_start``
     - 1
     - trace output, high in the cycle in which the first lane word of a flit leaves on ``o_phy_tx_data``

.. list-table:: PHY and sideband
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``o_phy_tx_data``
     - 18 x 32
     - transmit lanes 0 to 17, one word per lane per cycle, lanes 16 and 17 are spares
   * - ``i_phy_rx_data``
     - 18 x 32
     - receive lanes, retimed; physical lane i may be wired to the peer's lane i or 17-i
   * - ``o_sb_tx_valid``, ``o_sb_tx_data``
     - 1, 8
     - sideband transmit, one byte per cycle when valid
   * - ``i_sb_rx_valid``, ``i_sb_rx_data``
     - 1, 8
     - sideband receive

.. list-table:: AXI4 subordinate port (``i_s_axi_*``, ``o_s_axi_*``) and manager port (``o_m_axi_*``, ``i_m_axi_*``)
   :header-rows: 1

   * - channel
     - fields
   * - AW, AR
     - valid, ready, id[5:0], addr[63:0], len[7:0], size[2:0], burst[1:0], lock, cache[3:0], prot[2:0],
       qos[3:0], region[3:0]
   * - W
     - valid, ready, data[255:0], strb[31:0], last
   * - B
     - valid, ready, id[5:0], resp[1:0]
   * - R
     - valid, ready, id[5:0], data[255:0], resp[1:0], last
   * - reset
     - ``i_rst_n`` is ARESETn of both ports

.. list-table:: AXI4-Stream
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``i_s_axis_tvalid``, ``o_s_axis_tready``
     - 1, 1
     - input handshake
   * - ``i_s_axis_tdata``, ``i_s_axis_tkeep``
     - 512, 64
     - data; ``tkeep`` is contiguous from byte 0, and only the last beat of a packet may be partial
   * - ``i_s_axis_tlast``, ``i_s_axis_tdest``
     - 1, 2
     - end of packet, channel 0 to 3
   * - ``o_m_axis_tvalid``, ``i_m_axis_tready``
     - 1, 1
     - output handshake
   * - ``o_m_axis_tdata``, ``o_m_axis_tkeep``, ``o_m_axis_tlast``, ``o_m_axis_tdest``
     - 512, 64, 1, 2
     - as the input
   * - ``o_m_axis_tuser``
     - 1
     - with ``tlast``: the packet was cut by a link-down and is incomplete
   * - ``i_rst_n``
     - 1
     - ARESETn of both stream ports

.. list-table:: LL input, output and verdict
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``i_ll_valid``, ``o_ll_ready``
     - 1, 1
     - input handshake, one message per transfer
   * - ``i_ll_data``
     - 448
     - message bytes, byte k at bits [8k+7:8k]
   * - ``i_ll_tag``, ``i_ll_len``
     - 8, 6
     - tag chosen by the sender, length 1 to 56 bytes
   * - ``o_llo_valid``
     - 1
     - output beat valid; a copy is two consecutive beats, no backpressure
   * - ``o_llo_data``
     - 256
     - message bytes 0 to 31 in the first beat, 32 to 55 in the second (upper 8 bytes zero)
   * - ``o_llo_last``
     - 1
     - second beat of a copy
   * - ``o_llo_final``
     - 1
     - the copy is a corrected final copy and gets no verdict
   * - ``o_llo_tag``, ``o_llo_len``, ``o_llo_index``
     - 8, 6, 4
     - tag and length as received, receive index of the copy
   * - ``o_llv_valid``
     - 1
     - one verdict
   * - ``o_llv_index``, ``o_llv_tag``
     - 4, 8
     - the receive index and the tag exactly as they were emitted with the copy
   * - ``o_llv_commit``
     - 1
     - 1 commit, 0 poison
   * - ``o_llv_reason``
     - 2
     - 0 commit, 1 corrected, 2 uncorrectable or CRC failed, 3 aborted (retrain, link-down or a
       repeated message)
   * - ``o_llv2_valid``, ``o_llv2_index``, ``o_llv2_tag``, ``o_llv2_commit``, ``o_llv2_reason``
     - 1, 4, 8, 1, 2
     - second verdict lane with the fields of the first, for the checked verdicts of window copies (x8).
       It may fire in the same cycle as the first lane, never for the same index

.. list-table:: APB4
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - 1 each
     - APB4 control
   * - ``i_apb_paddr``, ``i_apb_pwdata``, ``i_apb_pstrb``, ``i_apb_pprot``
     - 12, 32, 4, 3
     - byte address, write data, byte strobes, protection (ignored)
   * - ``o_apb_pready``, ``o_apb_prdata``, ``o_apb_pslverr``
     - 1, 32, 1
     - completion; PSLVERR on an unmapped address

Flits
-----

A flit is 256 bytes sent as four 512-bit beats. Flit byte b lies in beat b/64 at bits [8(b mod 64)+7 :
8(b mod 64)]. A word is four bytes, little-endian, so word w holds bytes 4w to 4w+3 and lies in beat w/16 at
bits [32(w mod 16)+31 : 32(w mod 16)].

At x16, logical lane i carries bits [32i+31 : 32i] of one beat per cycle, so a flit takes 4 cycles. At x8,
logical lanes 0 to 7 carry the low half of a beat (bits [255:0]) in one cycle and the high half in the next,
so a flit takes 8 cycles. The transmitter sends a flit in every flit slot while the link is up.

.. list-table:: Flit words (t = 0, 4 or 8)
   :header-rows: 1

   * - words
     - content
   * - 0
     - header
   * - 1 to 15
     - LL descriptor and message when the header's LL bit is set, otherwise bulk
   * - 16 to 62-t
     - bulk, and in a flit of the x8 format the LL window in words 32 to 47 when it carries a message
   * - 63-t
     - CRC-32
   * - 64-t to 63
     - RS parity

Header
~~~~~~

.. list-table:: Header word (word 0)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [1:0]
     - type
     - 0 idle, 1 payload, 2 control, 3 payload with a segment boundary at word 32 (x8 format)
   * - [2]
     - LL
     - words 1 to 15 carry an LL message
   * - [12:3]
     - sequence
     - payload flits only; 0 in idle and control flits
   * - [19:13]
     - ack
     - low 7 bits of the sender's cumulative ack
   * - [20]
     - NAK
     - the ack field names the last good flit and a replay is requested
   * - [23:21]
     - credit class
     - class of the credit update
   * - [31:24]
     - credit count
     - cumulative freed units of that class, modulo 256

Payload flits (types 1 and 3) carry at least one bulk segment, consume the next sequence number and are
kept for replay. Idle flits carry no bulk but may carry an LL message, acks and credits. Control flits carry
the mode-switch countdown. Idle and control flits are never replayed.

LL message
~~~~~~~~~~

When the LL bit is set, word 1 is the descriptor and words 2 to 15 are the 56 message bytes (message byte k
is flit byte 8+k). Bytes beyond the length are zero.

.. list-table:: LL descriptor (word 1)
   :header-rows: 1

   * - bits
     - field
   * - [7:0]
     - tag
   * - [13:8]
     - length in bytes, 1 to 56
   * - [15:14]
     - zero
   * - [31:16]
     - message number

LL window at x8
~~~~~~~~~~~~~~~

At x8 a flit has a second LL position, the window in beat 2, so that a message never waits long for a
beat 0. Flits of the x8 format have a segment boundary at word 32: every new payload flit packed at x8 has
type 3, and idle, inserted idle and control flits sent at x8 keep the same boundary. New payload flits
packed at x16 have type 1 and no boundary.

- The window is a segment of kind 2 at word 32 with length 15. Word 33 is its descriptor, in the format of
  word 1, and words 34 to 47 hold the 56 message bytes, so message byte k is flit byte 136+k. Bytes beyond
  the length are zero. The bulk of the flit goes on at word 48.
- A flit without a window message has no window segment. Word 32 then starts a null or bulk segment.
- The transmitter decides the window four cycles after the flit's beat 0 decision, from the holding
  register at that cycle. It fills the window only in a flit sent at x8 whose type is idle, control or 3.
- A flit can carry one message in beat 0 and another in its window. They take consecutive message numbers,
  beat 0 first.
- A replayed type 3 flit sends its stored window as a null segment of 15 words, because LL content is never
  replayed.

The window costs bulk only where it is used. A type 3 flit spends one segment header at word 32 when its
bulk crosses that word, and a flit whose window carries a message gives up the 16 words of the window. At
16 parity the segment header is one word in 53.

Bulk segments
~~~~~~~~~~~~~

The bulk area starts at word 1, or at word 16 when an LL message rides in the flit, and ends at word 62-t.
Segments tile it exactly. Every segment starts with a header word. In a flit of the x8 format the segments
tile words 1 (or 16) to 31 and words 32 to 62-t separately, so a segment header always starts at word 32. A
type 3 flit whose second half could not be planned, because the link stopped, carries a null segment from
word 32 to the bulk end.

.. list-table:: Segment header
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [3:0]
     - kind
     - 0 null, 1 control, 2 LL window (skipped like a null segment), 8 to 15 bulk class 0 to 7
   * - [4]
     - SOM
     - a message starts with this segment
   * - [5]
     - EOM
     - the message ends with this segment
   * - [15:8]
     - length
     - bulk: data bytes that follow (1 to 244), occupying ceil(length/4) words; null: the number of words
       that follow the header (0 to 61); control: 4
   * - [31:16], [7:6]
     - zero
     -

A null segment pads unused space so that the receiver never walks word by word. The transmitter follows
these rules, and a receiver may rely on them:

- at most two segment headers start in one beat;
- at most two fragments of one class lie in one beat, counting a segment continued from the previous beat;
- at most four receive-buffer lines are written per class by one flit (a line is written when it fills or
  when a message ends in it);
- a flit packed for a smaller slot space than the mode it is sent in (a replay after a switch that raised
  the space, or a new flit packed during a switch) ends with a null segment from its packed end to the
  current bulk end, so a receiver handles up to three segment headers in one beat, the third being that
  null segment.

Control flits
~~~~~~~~~~~~~

A control flit (type 2) holds a control segment at word 1 (kind 1, length 4), its data word at word 2, and
a null segment from word 3 to the bulk end.

.. list-table:: Control word
   :header-rows: 1

   * - bits
     - field
   * - [1:0]
     - target FEC mode (0 off, 1 8 parity, 2 16 parity)
   * - [2]
     - target width (1 = x8)
   * - [7:6]
     - index of this control flit, 0 to 3
   * - [15:8]
     - flit slots from this flit to the first flit sent in the new mode
   * - other
     - zero

FEC and CRC
~~~~~~~~~~~

The flit forms two shortened Reed-Solomon codewords RS(128, 128-2t) over GF(2^8) with the field polynomial
x^8+x^4+x^3+x^2+1 (0x11D), alpha = 0x02 and generator roots alpha^1 to alpha^2t. Codeword A holds the even
flit bytes and codeword B the odd ones, in flit order, the first byte being the highest-degree coefficient.
The code is systematic and the 2t parity symbols of each codeword are the last ones, so the parity fills
the last 4t flit bytes. The three modes are FEC off (t = 0), 8 parity (t = 4) and 16 parity (t = 8).

The CRC is the zlib CRC-32 (reflected polynomial 0x04C11DB7, initial value and final XOR 0xFFFFFFFF) over
flit bytes 0 to 251-4t, stored little-endian in word 63-t. It covers the header. A flit whose CRC fails
after correction is dropped whole, header included.

.. list-table:: Slot space by mode
   :header-rows: 1

   * - mode
     - t
     - bulk end word
     - CRC word
     - slot bytes (words 1 to 62-t)
   * - FEC off
     - 0
     - 62
     - 63
     - 248
   * - 8 parity
     - 4
     - 58
     - 59
     - 232
   * - 16 parity
     - 8
     - 54
     - 55
     - 216

Bulk classes and credits
------------------------

Bulk traffic travels in eight classes. Each class is a first-in first-out message stream from the
transmitting bridge to the peer's receive buffer of that class, so order holds within a class. Nothing
orders one class against another.

.. list-table:: Classes
   :header-rows: 1

   * - class
     - content
     - receive buffer (64-byte lines)
   * - 0
     - AXI write request (AW and its W beats)
     - 128
   * - 1
     - AXI read request (AR)
     - 32
   * - 2
     - AXI read response (R beats)
     - 128
   * - 3
     - AXI write response (B)
     - 32
   * - 4 to 7
     - stream channels 0 to 3
     - 128 each (8 KiB)

Classes share the bulk words of payload flits by weighted round robin, with the weights of the ``WRR``
register. A class competes while it has words queued and credit for them. Shares count the data words of
bulk segments, and follow these rules:

- Classes that compete all the time get shares in proportion to their weights.
- A class that cannot use its share, because its queue runs empty or its credit runs out, gets what it can
  use. The rest goes to the other competing classes in proportion to their weights, so the arbitration
  is work-conserving.
- A class builds up no claim while it is idle.
- A class whose credit runs out during its turn keeps the turn, and the other competing classes use the
  space it leaves. Each of them gives back at most one quantum of that space (64 words per unit of its
  weight) in its later turns, so after a credit stall of any length the shares return to the weights once
  every class has had one turn.

For example, with weights 15, 1, 1 and 1 on four competing classes, where the first one's credit holds it
to 70% of the words, each of the other three gets 10%. Measured over at least 30,000 cycles, every
class's share lies between 0.9 and 1.1 times the share these rules give it.

A class that has words queued and credit for them, while no replay or mode switch runs, is placed in a
flit within 2 + S flit slots. S sums ceil(64 w / B) + 2 over the other competing classes, where w is the
weight of each and B is the fewest bulk words that a flit gives the turn holder. The bound holds while the
competing classes send messages of 256 bytes or more. Such a message never fits in one segment, so the
holder ends at most one message in a flit.

- A holder that waits for credit during its turn keeps the turn and resumes it when its credit returns.
  A class that filled beside it can then wait for the rest of that turn and for the holder's next one, so
  S holds one more term for that holder.
- A class keeps the deficit it was given before a write of ``WRR`` until it spends it. Until then the
  bound takes its old weight where that is larger.

B follows from the flit format. The holder's run starts a segment header in every region it enters and one
more for its next message. A region is the bulk area of an x16 flit (words 1 or 16 to 62-t), or at x8 each
of the two parts that tile separately (words 1 or 16 to 31, and 32 or, with a window message, 48 to 62-t).
B is also at most 49, because the limit of four lines written per class and flit stops a class only where
one more word would write a fifth line. That takes at least 49 words in the flit: one word that completes a
line begun earlier, one that ends the message in the next line, two whole lines of the next message and 15
words of a line left open. Where LL messages come and go, B is the smallest value of the formats in use.

.. list-table:: Fewest bulk words a flit gives the turn holder (B)
   :header-rows: 1

   * - flit
     - FEC off
     - 8 parity
     - 16 parity
   * - x16, no LL message
     - 49
     - 49
     - 49
   * - x16, LL message in beat 0
     - 45
     - 41
     - 37
   * - x8, no LL message
     - 49
     - 49
     - 49
   * - x8, LL message in beat 0
     - 44
     - 40
     - 36
   * - x8, LL message in the window only
     - 43
     - 39
     - 35
   * - x8, LL messages in beat 0 and the window
     - 28
     - 24
     - 20

With the reset weights the bound is 14 slots when four classes compete and 30 when all eight do, in every
format with B of 32 or more. With weight 15 on every other class and 1 on the waiting one it is 156 slots
where B is 49, 198 at x16 with 16 parity and LL messages in beat 0, and 352 at x8 with 16 parity and LL
messages in beat 0 and the window. Beside a holder of weight 15 that waits for credit at x16 with 16 parity
and LL messages in beat 0, a class of weight 1 among seven of weight 15 has 226 slots.

Every message starts on a new 64-byte line of the receive buffer, and one credit unit is one line. The
transmitter holds a credit counter per class, starting at the peer's buffer size at link-up, and takes
credit when it places words in a flit. A receiver frees a line when the read of the line from its buffer
RAM is issued. The line then waits in an output stage of one line, outside the credited space,
until the user port takes it. The receiver reports the cumulative number of freed lines of one class,
modulo 256, in every header it sends. It picks the class with the most unreported lines, and the lower
class number on a tie. When no class has unreported lines, and in at least every eighth header regardless,
it reports the classes in round robin, so a report lost with a dropped header is repeated. Credits are
taken only from flits whose CRC passes.

Sequence numbers, acks and replay
---------------------------------

Payload flits carry 10-bit sequence numbers, starting at 0 after link-up. At most 64 payload flits are
unacked at any time.

- The receiver delivers a payload flit whose CRC passes and whose sequence number is the expected one, and
  advances its cumulative ack. It drops a duplicate, and it drops every flit after a gap until the expected
  flit arrives.
- Every header carries the low 7 bits of the cumulative ack. The transmitter expands the field against its
  last acked sequence number, last_acked + ((ack - last_acked) mod 128), and accepts the result a when
  (a - last_acked) mod 1024 <= (newest_sent - last_acked) mod 1024. With a full window this admits 65
  values. Anything else is discarded and counted in ``CNT_BAD_ACK``.
- A receiver sends a NAK once per error episode: in the next header after the first failing or
  out-of-order flit, and again only after the expected flit has arrived. The NAK's ack field names the last
  good flit. A NAK naming last_acked is valid. A header carries one NAK, so an episode that opens before
  the NAK of the previous episode has been sent shares that NAK.
- A valid NAK starts a replay from the flit after its ack field, also while a replay is running. A replay
  resends the stored flits in order with fresh headers (ack, NAK, credit update). New payload flits wait
  until the replay has sent the newest stored flit.
- When no ack advances for ``REPLAY_TIMEOUT`` cycles while flits are unacked, the transmitter replays from
  the oldest unacked flit. After ``REPLAY_LIMIT`` replays without progress it requests a retrain. A retrain
  keeps the sequence numbers and stored flits and replays from the oldest unacked flit afterwards.
- At link-up ``last_acked`` and ``newest_sent`` are 1023 and the receiver expects sequence 0, so its first
  headers ack 1023, which is valid.
- A receiver delivers nothing before its own transmitter starts sending flits. A payload flit of the peer
  that arrives earlier (the peer's link came up first, for example after a lost READY) is not delivered and
  opens no error episode. The late adapter's first headers therefore still ack 1023, its first payload flit
  after that is ahead of sequence 0 and draws a NAK, and the peer resends from sequence 0. The ack and
  credit fields and the control word of such a flit are used, and its LL message is delivered at once.
- Any flit whose CRC fails opens an error episode, whatever its type. With nothing outstanding the NAK names
  ``newest_sent`` and no replay starts, and a NAK naming ``newest_sent`` ends a running replay.
- An ack that reaches or passes the replay pointer moves the pointer to the flit after the ack, and the
  replay ends when the ack covers ``newest_sent``. A timeout, also during a replay, restarts the replay from
  the oldest unacked flit.
- At the receiver a flit with (expected - seq) mod 1024 in 1 to 64 is a duplicate. Any other unexpected flit
  lies 1 to 63 ahead and arrives only while an error episode is open. A valid ack is never discarded unless
  a CRC error escaped detection, so ``CNT_BAD_ACK`` counts escapes only.
- The replay limit counts timeout replays as well as NAK replays, and not the replay that follows a
  retrain.
- A stored flit keeps its whole bulk area. Where it carried an LL message in words 1 to 15, the replay gives
  those words a fresh LL message or a null segment. Where it carried bulk there, the bulk is resent as
  stored, and a waiting LL message rides an idle flit inserted just before it. The slot after such an
  inserted flit always carries the stored flit, and LL input is held off for it, so no accepted LL message
  waits more than one slot. Where the current mode has a larger bulk area than the stored flit, a null
  segment pads from the stored end to the new bulk end.

LL messages
-----------

An LL message is accepted by one handshake on ``i_ll_valid``/``o_ll_ready``. The adapter holds one message.
``o_ll_ready`` stays low from the accepting cycle until the next LL position has taken the message: beat 0
of the next flit, or at x8 the window of the flit in its slot. At most one message is accepted per flit slot
at x16 and two at x8, and while flits flow none waits more than one slot. LL messages have no credit and are
never replayed.

``o_ll_ready`` is also low while the transmitter sends no flits: while the link is down, in bring-up and
training, and in a retrain from its abort until flits start again. For a link that is up, the abort cycle is
the first cycle in which ``o_link_up`` is low. A message accepted before the abort and not yet placed waits
in the holding register for the first LL position after the retrain, and the 14-cycle limit does not cover
it.

Some slots cannot take a message, and LL input is held off ahead of them so that no message waits for them:

- When a message waits at the decision of a control slot, an idle flit carrying only that message is
  inserted before the control flit, and LL input stays off through the control slots that follow, at both
  widths.
- At x8 a slot whose flit has no window (a replayed flit, or a flit planned for x16 and sent at x8) holds
  LL input off from its decision to its window decision four cycles later, so a message accepted in that
  slot waits at most three cycles for the next beat 0.

At the receiver the message leaves as a speculative copy before FEC or CRC are done. A raw beat 0
qualifies for a copy when its header has type idle, payload or 3 and the LL bit set, and its descriptor has
bits [15:14] zero and a length of 1 to 56. A raw beat 2 read at x8 qualifies when the raw header of its flit
has type idle, control or 3, word 32 is a window header (kind 2, length 15, all other bits zero) and the
descriptor in word 33 passes the same test. The message number may take any value. The copy carries the
tag, length and bytes of the raw beat and a 4-bit receive index that counts every emitted copy. Every
speculative copy gets exactly one verdict, which names the copy by its index and repeats the tag as
emitted. Verdicts may come out of the order of the copies, and speculative copies leave in the order of
their flits.

The receive index, not the tag, identifies a copy. Two copies that wait for their verdicts at the same time
can carry the same tag, for example the two reads of a flit read twice, or a copy whose raw tag an error
changed into the tag of another message. A consumer must match each verdict to its copy by
``o_llv_index``. Senders need not keep tags unique.

A verdict commits only when the flit of the copy passes its CRC, no correction touched bytes 0 to 63 (bytes
0 and 128 to 191 for a window copy), and the message number has not been delivered before. Every other
verdict is a poison with a reason. Checked verdicts of window copies leave on the second verdict lane,
because a flit with a message in both positions owes both verdicts in the cycle of its join. Aborted
verdicts and the poison of a hidden message leave on the first lane for both positions.

Message numbers
~~~~~~~~~~~~~~~

The transmitter keeps a 16-bit message counter. Every LL message placed in a flit takes the counter value
as its message number, and the counter advances by one. This holds for every flit that carries a message:
new payload and idle flits, inserted idle flits and replayed flits that take a fresh message. Link-up
clears the counter, and a retrain keeps it. A message is placed in exactly one flit slot, so two flits with
the same number reach the receiver only when the lanes deliver one flit twice. A message in a flit cut by a
retrain or a link-down is lost, and its number is not used again.

There is one exception, for the LL window. A message whose beat 2 is stopped by an abort before it leaves
the flit packer (an abort in the cycle after the window decision) has sent no byte. The transmitter keeps it
with its number and places it again after the retrain, ahead of the holding register, in the first LL
position that comes. A link-down drops it and counts it in ``CNT_LL_FLUSH``, because link-up clears the
counter and the receiver's window of numbers. Should a copy of that number ever have been delivered, the
number makes the second placement a repeat.

The receiver keeps a window of delivered numbers: the highest delivered number H and a 32-bit map in which
bit k is set when number (H - k) mod 2^16 has been delivered. Link-up empties the window, and a retrain
keeps it. Delivered means a commit, or a poison with reason 1 followed by the final copy. A message that
only the corrected header shows is delivered by its final copy.

The window is checked for every flit whose CRC passes after correction and whose corrected header has the
LL bit set and a type other than control. For a flit read at x8 it is then checked a second time for the
LL window, when the corrected type is idle, control or 3 and the corrected words 32 and 33 pass the tests
of the tap, against the window as the beat 0 check left it. With n the corrected message number and
k = (H - n) mod 2^16:

- n is a repeat exactly when the window is not empty, k is below 32 and bit k is set.
- Every other number is new, and its message is delivered. When k is below 32, bit k is set. Otherwise n
  becomes H with bit 0 set, and the other bits move up by d = (n - H) mod 2^16 when d is below 32 (bits
  moved past 31 are dropped) and are cleared when d is 32 or more.
- So a number ahead of H by 1 to 2^15 - 1 is new, and so is a number 32 or more behind H, which restarts
  the window at that number.
- The first number after link-up is new and becomes H.

The checks follow the order in which the receiver gives verdicts, which can differ from the flit order,
and each check sees the window as the check before it left it. The corrected number is bytes 6 and 7 of
the raw beat 0 with the decoder's corrections of those two bytes applied, in the same way as the header
is corrected from bytes 0 and 1. Words 32 and 33 of the LL window (bytes 128 to 135, number in bytes 134 and
135) are corrected the same way.

A repeat lies at most 16 numbers behind H at x16 and 31 at x8, where a flit carries up to two numbers: the
second read of a flit follows the first by one flit slot, and the receive decoder holds at most 16 flits, so
verdicts are reordered across fewer than 16 flits. A window of 32 numbers therefore catches every repeat,
and a fresh message is taken for a repeat only after more than 65,504 numbers in a row have been lost. Both
ends clear the counter and the window at the same link-up. Should they disagree, a number 32 or more away
from H restarts the window, so messages are lost only when the counter restarts less than 32 numbers below
H, and then at most 32 of them.

.. list-table:: LL verdicts
   :header-rows: 1

   * - case
     - verdict
     - after it
   * - CRC passes, no correction in bytes 0 to 63 of the flit
     - commit
     -
   * - CRC passes after a correction in bytes 0 to 63
     - poison, reason 1
     - the corrected copy, ``o_llo_final`` set, corrected tag, same index
   * - uncorrectable, or CRC fails
     - poison, reason 2
     - nothing; the message is lost
   * - flit cut by a retrain or link-down (see below)
     - poison, reason 3
     - nothing
   * - the raw LL bit was set by an error (corrected header has no LL)
     - poison, reason 1 (CRC passes) or 2
     - nothing
   * - the corrected header shows LL but the raw beat 0 did not qualify for a copy (LL bit clear, type
       control, or a descriptor with reserved bits set or a length of 0 or above 56)
     - one poison (reason 1) with a new index, and no speculative copy. The index is taken when the joiner
       offers the final copy to the LL output, so copies emitted before then, also of later flits, take
       their indices first
     - the corrected copy with that index, ``o_llo_final`` set
   * - CRC passes, and the message number was delivered before (a flit read twice)
     - poison, reason 3
     - nothing; a message that only the corrected header shows gets no copy and no verdict
   * - flit of the previous link not yet joined at the next link-up (``link.rst``), ahead of the rows
       for a correction, a raw LL bit set by an error and a raw beat 0 that did not qualify
     - poison, reason 3 when the CRC passes and 2 otherwise, whatever the correction
     - nothing; the message is lost, and a message that only the corrected header shows gets no copy and
       no verdict

The row for a flit of the previous link cannot be reached at the ports, because the next link-up comes
only after the receive path has drained (``link.rst``). It holds for the receive unit alone.

A copy from the LL window follows the same table. Its correction range is byte 0 and bytes 128 to 191, and
the corrected type with the corrected words 32 and 33 take the place of the corrected header. A type 1 flit,
or any flit read at x16, has no window, whatever its words 32 and 33 hold. A checked window verdict leaves
on the second lane; an aborted one and the poison of a hidden window message leave on the first.

A retrain or link-down cuts every flit whose last beat has not passed the 3-cycle receive pipeline by the
abort cycle, that is every flit whose last beat is at the receive pins 2 cycles or less before the abort
cycle, or later. A flit whose last beat was at the pins 3 or more cycles before the abort cycle is whole,
and its copy gets its verdict from the checks like any other. When both copies of a cut flit are open, the
aborted verdict of the beat 0 copy comes first and that of the window copy follows.

A message in a flit that fails its checks and whose raw beat 0 did not qualify gets no copy and no verdict.
It is lost, and the receiver does not know it was sent.

Final copies need no verdict, and speculative copies have priority on the output. The first beat of a
speculative copy is on the output 4 cycles after its beat is at the receive pins. While beats arrive, the
first beat of a final copy is on the output only 4 cycles after beat 0 or 2 at x16, or any beat at x8, is at
the receive pins, when that beat makes no speculative copy, no beat that can make one (beat 0, or beat 2
at x8) is at the receive pins in the next cycle, and the output is free. The last x8 beat before an x16
flit is therefore no start. While the receiver looks for flit 0 after training no final copy starts, and
with no beats arriving otherwise (link down, or a retrain before its alignment) a final copy starts in any
cycle in which the output is free. Its second beat never meets the first beat of a speculative copy, so final copies delay
no speculative copy. A final copy that owes no poison verdict starts by its fourth waiting cycle, because
every four cycles of one width hold such a start cycle. At a width switch two start cycles lie five cycles
apart once (x16 to x8) or seven (x8 to x16).

At x8 a slot of eight cycles can bring two speculative copies of two beats each, so the output can be busy
in every cycle. With verdicts at the 40-cycle limit at most 12 copies then wait for a verdict, within the
16 receive indices.

The latency limits are the specification's: at most 14 cycles from the input handshake to the peer's
first output beat at either width, channel delay excluded, and a verdict at most 10 cycles after the
flit's last beat at the receive pins when each codeword has at most two symbol errors, and at
most 40 cycles for any correctable pattern. A beat is at the receive pins in the cycle in which the word of
the latest good lane arrives (at x8, of its second half), spares and lanes unused at x8 included. The
receiver deskews every good lane to the latest one, so that a spare can be brought in at any flit boundary,
and a lane that carries no word of the beat but lags the others therefore delays every beat. The channel
delay of an LL message is the delay of the latest good lane, so at x8 the cycle of the second half of beat
0 counts in the 14 cycles, and lane skew counts as channel delay.

Copies across a slip
~~~~~~~~~~~~~~~~~~~~

When the lanes slip against the flit boundary (see flit alignment in ``link.rst``), the receiver keeps the
old boundary and reads every flit from the wrong words until the retrain finds the boundary again. It cannot
tell such a flit from a corrupted one, so the rules above apply unchanged:

- A flit is read across a slip when any of its words is read after the slip with the old boundary. This
  covers the flit in which the slip happens and every later flit up to the retrain.
- Its raw beat 0 may qualify for a copy. The copy then carries whatever tag, length and bytes the raw words
  hold, which may be those of no message that was sent, and it takes the next receive index.
- The copy never commits. The words of a flit read across a slip do not form the flit that was sent, so the
  CRC fails after any correction and the verdict is a poison with reason 2, or reason 3 when the retrain
  cuts the flit. A commit would need an undetected CRC error.
- A message sent in a flit read across a slip gets no committed copy. When the slip happens after beat 0
  of its flit has been read, the copy holds the message but is poisoned, because the later beats were
  misread. Otherwise the message gets no copy at all.
- The rules do not depend on how long the alignment loss takes to detect. With FEC off the receiver reads
  misaligned flits until the replay limit requests a retrain, and every copy made in that time is poisoned.
- Receive indices keep counting through the slip and the retrain, and verdicts owed for copies of flits
  that arrived whole before the retrain are given as the decoder drains.

These rules cover a slip by a number of cycles that is not a whole number of flit slots (4 cycles at x16,
8 at x8). A slip by whole flit slots keeps the boundary, and from the slot after the slip on the receiver
reads whole flits again, one slot late:

- When the slip falls inside a flit, that flit fails and is then read a second time whole, so its message
  can get a poisoned copy and after it a committed one.
- When the slip falls exactly between two flits, the flit before it is read twice whole. Both reads carry
  the same message number, so whichever read is checked second is a repeat and gets reason 3, and the
  message is delivered once. This holds for payload and idle flits alike. A payload flit read twice is
  also dropped as a duplicate by its sequence number.
- When the first read fails its checks, the window is left alone and the second read delivers the message.

Repeats in replays
~~~~~~~~~~~~~~~~~~

A replay resends payload flits that the receiver may already hold. Where the stored flit carried an LL
message, the replayed flit carries a fresh message with a fresh number, or none. A fresh message in a
replayed flit is therefore new to the window and commits like a message in any other flit, whether the
receiver delivers the flit's bulk or drops it as a duplicate. Whether a flit is a repeat depends only on
its message number, never on its type or sequence number.

Reset
~~~~~

A reset of an adapter ends every copy on its own LL output. Verdicts still owed for copies emitted before
the reset are not given, because the logic that waits for them is reset with the adapter. The first copy
after the reset has receive index 0. For the peer the reset is a peer restart, and the link-down rules
below apply to its own LL output.

AXI4
----

The subordinate port carries the local manager's requests to the peer, and the manager port issues the
peer's requests locally. Data is 256 bits, IDs 6 bits and addresses 64 bits. Every burst type and length is
carried, and exclusive accesses pass through with their response. Up to 32 reads and 32 writes are
outstanding on each port; the subordinate holds ``awready`` or ``arready`` low at the limit.

- Order: writes with one ID complete in issue order, and so do reads with one ID, end to end. A read and a
  write to the same address travel in different classes, so their order is free, exactly as between AXI
  read and write channels.
- Responses and requests use separate classes and credits, so responses always drain.
- Throughput: the subordinate takes one single-beat read per cycle, and one single-beat write per cycle.
  A W beat is taken one cycle after its AW at the earliest, so the W beat of one write goes with the AW of
  the next. Both rates hold as long as the link takes the request lines and the responses come back within
  the outstanding limit.
- Link-down: every request open at the subordinate when the link goes down, and one accepted in the
  cycle of the link-down, ends with SLVERR. A read gets the rest of its ``len+1`` R beats with RLAST on the
  last (beats already delivered count), and a write gets one B after its last W beat. See the drain bound
  below.
- While the link is down after that drain, new requests are accepted and answered with SLVERR. After
  link-up the subordinate holds ``awready`` low until every write answered that way has completed, and
  ``arready`` likewise for reads.
- The manager port completes bursts already issued, sending missing W beats with WSTRB zero, and drops
  their responses. After link-up it takes no new request from the link until those bursts have completed.

Link-down drain
~~~~~~~~~~~~~~~

The requests open at a link-down are answered at full rate, and the link does not come up again before
the last of them has ended. The link-down cycle is the first cycle in which the link counts as down at the
ports.

- From the cycle after the link-down the subordinate holds ``arready`` low until every read open at the
  end of the link-down cycle has ended, and ``awready`` likewise for writes.
- Reads: the last R beat is taken at most 2 + B + S cycles after the link-down cycle. B is the number of R
  beats those reads still owe at the end of the link-down cycle, and S the number of cycles in which
  ``rvalid`` is high and ``rready`` low. A 256-beat read therefore drains at one beat per cycle.
- Writes: the last B is taken at most 2 + N + S cycles after the later of the link-down cycle and the last W
  beat of those writes. N is the number of those writes still open at that point, and S the number of
  cycles in which ``bvalid`` is high and ``bready`` low. W beats of those writes are taken as they come,
  and a write whose W beats never come holds the drain open.
- Responses from the peer stop at the link-down cycle. Beats already in the R or B output stage, which
  holds at most two beats or answers, leave first and count in B or N.
- The next bring-up waits until both drains have ended. The adapter stays in the down state (or disabled,
  when ``CTRL.LINK_EN`` is clear) until then, so no request open at a link-down is still open at the next
  link-up. The drain bound depends on the local manager taking responses, and a manager that holds
  ``rready`` or ``bready`` low keeps the link down for as long.

AXI4-Stream
-----------

The input port takes packets on four channels selected by ``tdest``. Each channel is credited separately
against an 8 KiB receive buffer at the peer. The input port takes beats in order, so when the peer stalls
one channel long enough for its transmit queue to fill, a beat for that channel holds the input port for
every channel until the queue drains. The output port delivers whole packets, and
beats of one packet are never interleaved with another channel's.

- Link-down at the receiver: a packet partly delivered ends with a beat that has ``tlast`` and ``tuser``
  set and ``tkeep`` zero. That beat is presented from the cycle after the link-down at the earliest and
  waits for ``tready``, also past the next link-up, and no beat of another packet goes out before it. The
  rest of the packet is never delivered, and a packet of which nothing was delivered is lost whole.
- Link-down at the sender: input is accepted and discarded while the link is down, and counted in
  ``CNT_STREAM_DROP``. After link-up a channel that was in the middle of a packet keeps discarding until
  that packet's ``tlast``, so a packet is delivered whole or not at all.

Link control
------------

``link.rst`` describes the sideband messages, training, lane repair and link states. The behaviour seen at
the ports is as follows.

- Bring-up starts when ``CTRL.LINK_EN`` is set on both adapters. The adapters exchange parameters over the
  sideband, train all 18 lanes, find the lane map, reversal and bad lanes, deskew, and start flits at an
  agreed boundary in the mode written to ``MODE_REQ`` (the leader's request wins if they differ).
- Mode or width switch: a write to ``MODE_REQ`` while the link is up starts a switch. Both adapters agree
  over the sideband; when both request at once, the leader's request wins and the other is dropped. Each
  transmitter then packs flits to the smaller of the old and new slot space, waits until every stored flit
  packed for more space has been acked, and sends four control flits naming the target mode and the slots
  left (24, 23, 22 and 21 from the first). Payload continues between them. The receiver counts every flit
  slot, whether its CRC passes or not, and switches at the named flit boundary on any control flit whose CRC
  passes. A control flit with n slots left is followed by n - 1 more flits in the old mode, and later
  control flits name the same boundary. No bulk is lost, and payload stops for at most
  256 cycles. ``STATUS.SWITCH_BUSY`` shows an open switch as the registers section states, and a write to
  ``MODE_REQ`` while a switch is open is kept and starts the next switch when the current one ends.
- Lane repair: when the corrected symbols of one lane reach ``REPAIR_THRESH``, the receiver asks the peer
  to mirror that lane onto a spare and moves its map at a flit boundary. Payload does not stop. A repair
  request during a mode switch waits until the switch ends.
- Retrain (replay limit, lost flit alignment, or ``CTRL.RETRAIN``): lanes train again, link-layer state
  survives, and flits cut by the retrain give their LL copies an aborted verdict. A retrain brings the link up
  in the mode last agreed, except that while a switch is unfinished in either direction (from the agreement
  to that transmitter's last old-mode slot) it comes up in whichever of the old and new modes has the larger
  slot space and runs the switch again.
- Link-down (``CTRL.LINK_EN`` cleared, a peer restart, a failed retrain, or a sideband time-out): the adapter
  completes everything it accepted as described for each port and flushes the LL holding register and a
  message held for a cut LL window (counted in ``CNT_LL_FLUSH``). The next link-up starts from fresh
  sequence numbers, LL message numbers and credits once all queues are empty and the AXI drain has ended.
- LL copies at link-down: a copy whose flit was cut gets an aborted verdict at once. Copies of flits that
  arrived whole get their verdicts from the receiver as the decoder drains, during the link-down or after a
  later link-up, and none of them is dropped. A copy whose checks end only after the next link-up is
  poisoned, and that flit delivers nothing, as the verdict table states. Once every flit that the receive
  path held at the link-down has left it, every copy still pending from before the link-down gets an
  aborted verdict. This holds when the link is up again and new flits keep arriving. Every copy therefore
  gets exactly one verdict.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - AXI read and write to one address
     - different classes; the order is free
   * - two AXI requests with one ID
     - complete in issue order
   * - LL message and bulk data sent in the same cycle
     - independent; LL takes beat 0 of the next flit, bulk fills the rest
   * - two LL messages offered back to back
     - the second is accepted after the first has been placed in a beat 0
   * - both adapters request a mode switch at once
     - the leader's request wins; the other adapter's request is dropped and ``MODE_REQ`` reads back the
       agreed mode
   * - firmware writes ``MODE_REQ`` while the adapter's own SWITCH request waits for its acknowledge
     - the request on its way is not changed. When the peer accepts it, the link switches to the mode asked
       for first. If ``MODE_REQ`` then holds another mode, a second switch to that mode starts once the
       first has finished, and ``SWITCH_BUSY`` stays set until the second ends. A write of the mode already
       asked for adds nothing: one SWITCH request and one switch. After a busy refusal the request is sent
       again with the mode that ``MODE_REQ`` holds then. When the request loses to the leader, ``MODE_REQ``
       reads back the leader's mode, as for any crossing request
   * - firmware writes ``MODE_REQ`` during an agreed switch
     - the write is kept and starts a new switch after the current one when it asks for another mode than
       the one being switched to
   * - lane repair requested during a mode switch
     - the repair waits until the switch ends
   * - NAK arrives during a replay
     - the replay restarts from the flit after the NAK's ack
   * - APB write to a counter while it counts
     - the write clears the counter in its access phase, and an event that reaches the counter in that
       cycle is lost. Events reach ``CNT_LL_POISON`` in the cycle of the poison verdict on either lane,
       ``CNT_RETRAIN`` in the first cycle in which ``o_link_up`` is low, ``CNT_LL_FLUSH`` in the cycle
       after the link-down cycle, and ``CNT_STREAM_DROP`` in the cycle after the handshake of a beat
       discarded while the link is down (later for a beat that waits in the input stage). A read shows an
       event from the cycle after it reaches the counter, so a discarded stream beat shows two cycles after
       its handshake. The ports show no fixed cycle for the events of the other counters
   * - AXI request, stream beat or LL message accepted in the first cycle of link-up
     - carried to the peer. The ports see the link as up from the cycle in which the transmitter starts
       sending flits (the align state of ``link.rst``, before ``o_link_up`` rises), and the same link
       state decides acceptance and outcome. An AXI request is accepted in that cycle only when no
       request answered with SLVERR is still outstanding in its direction
   * - AXI request or stream beat accepted by an adapter whose link came up before the peer's
     - carried to the peer exactly once and in order. The peer refuses flits that arrive before its own
       transmitter starts, and they are sent again after its first NAK or a replay timeout, so they reach
       the peer's ports after its link-up
   * - AXI request or stream beat accepted in the cycle of a link-down
     - AXI: answered with SLVERR; stream: discarded. LL input is not accepted while the link is down
   * - AXI request offered while requests open at a link-down are still being answered
     - held until every request of its direction open at the link-down has ended, then accepted and
       answered with SLVERR if the link is still down
   * - stream beat accepted while the link is up, still in the input stage at a link-down
     - discarded, with the rest of its packet
   * - receiver verdict for an LL copy during or after a link-down
     - passed on; only copies still pending once the flits held at the link-down have left the receive
       path get an aborted verdict
   * - two flits with one LL message number pass their CRC (a flit read twice)
     - the message is delivered once, by the read that is checked first, and the other read is aborted;
       which read is checked first is free
   * - a replayed payload flit with a fresh LL message passes its CRC
     - the message is delivered, also when the flit's bulk is dropped as a duplicate

Registers
---------

Registers are 32 bits at 12-bit byte addresses. Unlisted addresses read 0 and answer PSLVERR. A write to a
read-only register (``ID``, ``STATUS``, ``LANE_STATUS``) is ignored and completes without PSLVERR. Counters
are 32-bit, saturate, and clear on any write. ``sw/kd_regs.h`` has the same map for software.

``o_apb_pready`` is low while ``i_rst_n`` is low and in the first cycle after it rises, and high from then
on, so an access never waits except at reset. A transfer whose setup phase falls in that first cycle
completes in the second cycle like any other. A transfer whose access phase falls in the first cycle (its
setup phase was in reset) is held for one cycle and completes in the second. Either way a write takes effect
exactly once, and a transfer while ``i_rst_n`` is low has no effect.

A write changes the register at the end of its access phase. A read returns the register as it stood in its
setup phase (for the transfer held at reset, in the first cycle after reset), so a field that reads 1 from
cycle X is returned by a read whose setup phase is in cycle X or later.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields
   * - 0x000
     - ID
     - RO
     - 0x4B44_0100
   * - 0x004
     - CTRL
     - RW
     - [0] LINK_EN: 1 brings the link up and keeps it up, 0 takes it down with a drain. [1] RETRAIN:
       writing 1 starts a retrain, reads 0. Reset 0
   * - 0x008
     - MODE_REQ
     - RW
     - [1:0] FEC (0 off, 1 8 parity, 2 16 parity), [2] WIDTH (1 = x8). Before link-up the mode to come up in;
       while up a write starts a switch. Reset 0
   * - 0x00C
     - STATUS
     - RO
     - [3:0] link state, [4] link up, [5] SWITCH_BUSY (a mode switch is open, see below), [7:6] transmit
       FEC, [8] transmit width, [10:9] receive FEC, [11] receive width, [12] leader strap, [16] spare lane
       16 carries a logical lane, [17] the same for lane 17 (as ``LANE_STATUS`` [24] and [29])
   * - 0x010
     - WRR
     - RW
     - weight of class c in bits [4c+3:4c], 0 counts as 1, shared as in bulk classes and credits. Reset
       0x1111_1111
   * - 0x014
     - REPLAY_TIMEOUT
     - RW
     - [15:0] cycles without ack progress before a timeout replay. Reset 384, about 2.5 round trips at
       ``PHY_DLY=32``. A receiver sends no second NAK in an error episode, so a lost NAK, or a replayed flit
       that fails again, is recovered only by this timeout. Each such loss stops payload at the transmit
       pins for at most ``REPLAY_TIMEOUT`` + 32 cycles (the timer starts at the last ack progress or replay
       start, and a replay reaches the pins within 32 cycles of its start). The 256-cycle limit of a mode
       switch does not cover these recovery gaps
   * - 0x018
     - REPLAY_LIMIT
     - RW
     - [7:0] replays without progress before a retrain request. Reset 8
   * - 0x01C
     - LANE_STATUS
     - RO
     - [17:0] bad physical lanes, [18] reversed, [23:20] logical lane on spare lane 16 with [24] valid,
       [28:25] logical lane on spare lane 17 with [29] valid. At x8 a spare shows in use only with one of
       logical lanes 0 to 7 on it. A spare on which the kept x16 assignment places one of lanes 8 to 15
       shows from the flit at which the receiver switches to x16
   * - 0x020
     - REPAIR_THRESH
     - RW
     - [15:0] corrected symbols on one lane that start a repair, 0 turns repair off. Reset 0
   * - 0x030
     - IRQ_STATUS
     - RW1C
     - [0] link up, [1] link down (see below), [2] uncorrectable flit, [3] replay (as ``CNT_REPLAY``),
       [4] retrain, [5] LL poison, [6] mode switch done, [7] lane repair, [8] ack or NAK discarded
   * - 0x034
     - IRQ_ENABLE
     - RW
     - the same bits. Reset 0
   * - 0x040
     - CNT_CORRECTED
     - counter
     - corrected symbols
   * - 0x044
     - CNT_UNCORR
     - counter
     - uncorrectable flits
   * - 0x048
     - CNT_CRC_FAIL
     - counter
     - flits whose CRC failed after correction
   * - 0x04C
     - CNT_REPLAY
     - counter
     - replays started by a NAK or a timeout. The replay that follows a retrain is not counted
   * - 0x050
     - CNT_LL_POISON
     - counter
     - LL poison verdicts
   * - 0x054
     - CNT_BAD_ACK
     - counter
     - acks and NAKs discarded by the validity rule
   * - 0x058
     - CNT_STREAM_DROP
     - counter
     - stream beats discarded: beats accepted while the link is down, a beat still in the input stage at a
       link-down, and after a link-up the beats up to the ``tlast`` of a packet that a link-down cut
   * - 0x05C
     - CNT_LL_FLUSH
     - counter
     - LL messages flushed at link-down, from the holding register or held for a cut LL window
   * - 0x060
     - CNT_RETRAIN
     - counter
     - retrains
   * - 0x080 + 4i
     - CNT_LANE_ERR[i]
     - counter
     - corrected symbols on physical receive lane i, i = 0 to 17

Switch busy
~~~~~~~~~~~

``STATUS.SWITCH_BUSY`` is set while a mode switch of the adapter is open. A switch opens in two ways:

- A ``MODE_REQ`` write in the align, up, switch, repair or retrain state (link state 3 to 7) that asks for
  another mode than the one last agreed, and for x16 only while the lanes allow x16. ``SWITCH_BUSY`` is set
  from the cycle after the write's access phase, so a ``STATUS`` read whose setup phase follows the write
  directly returns it set.
- The adapter accepts the peer's SWITCH request. ``SWITCH_BUSY`` is set from the cycle after the acceptance.

A write that opens no switch (the mode last agreed, x16 while the lanes allow only x8, or a write in the
disabled, param, train, drain or down state) leaves ``SWITCH_BUSY`` as it was. An open switch stays open
while its SWITCH request waits for the acknowledge, through a busy refusal and the resend, through a
crossing request lost to the leader (the leader's switch follows), and through a retrain. It closes in
three ways:

- It has finished in both directions at this adapter, as ``link.rst`` defines it: the transmitter has
  taken the slot of its first flit in the new mode and the receiver runs in the new mode. ``SWITCH_BUSY`` falls one
  cycle before ``IRQ_STATUS`` bit 6 is set, unless a kept ``MODE_REQ`` write opens the next switch in the
  same cycle, in which case it stays set and bit 6 is set for the switch that finished.
- A retrain leaves the lanes able to carry x8 only while the open request asks for x16. The request is
  dropped and ``SWITCH_BUSY`` falls at the lane assignment of the retrain.
- The link goes down. ``SWITCH_BUSY`` reads 0 from the first cycle of the drain state.

Link-down interrupt
~~~~~~~~~~~~~~~~~~~

Every link-down from the align, up, switch, repair or retrain state (link state 3 to 7) sets
``IRQ_STATUS`` bit 1, including one from the align state before ``o_link_up`` has risen. The link then
enters the drain state, and bit 1 reads 1 from the second cycle of the drain state. A bring-up that ends in
the param or train state (a failed lane assignment, a training time-out, a ``LINK_EN`` clear or a peer
restart) sets no bit. ``IRQ_STATUS`` bit 0 is set by every bring-up that reaches ``o_link_up``, so a
link-down from the align state is the one case in which bit 1 is set without a bit 0 before it.

