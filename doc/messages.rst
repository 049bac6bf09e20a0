AXI messages on the link
========================

The AXI bridge carries its traffic in four bulk classes: write request (class 0), read request (class 1),
read response (class 2) and write response (class 3). Each class is a first-in first-out stream of
messages from one adapter's bridge to the peer's bridge, so writes with one ID, and reads with one ID,
complete in issue order end to end. This note gives the byte layout of those messages. The link layer
moves them as opaque byte streams and does not look inside.

Messages and records
--------------------

A message is a sequence of records. A record is a whole number of 32-bit words, and the records of a
message follow each other with no gap, starting at byte 0 of the message. Words are little-endian: word
``w`` of a message holds message bytes ``4w`` to ``4w+3``, byte ``4w`` in bits [7:0].

Between the bridge and the link layer a message travels as 64-byte lines (``kd_line_t``). Message byte
``k`` lies in line ``k / 64`` at bits [8(k mod 64)+7 : 8(k mod 64)]. The first line has ``som`` set and the
last line ``eom``. Every line but the last is full, and ``bytes`` is the number of bytes in the line minus
one, so it is always 3 modulo 4 for these classes. Every message starts on a new line, which is also the
unit of credit.

We use four record types.

.. list-table:: Record types
   :header-rows: 1

   * - record
     - words
     - used in
   * - address descriptor
     - 4
     - write request (AW), read request (AR)
   * - W beat
     - 9
     - write request
   * - R beat
     - 9
     - read response
   * - B response
     - 1
     - write response

Address descriptor
~~~~~~~~~~~~~~~~~~

AW and AR use the same 16-byte descriptor. Bit positions count from bit 0 of word 0.

.. list-table:: Address descriptor (16 bytes)
   :header-rows: 1

   * - bits
     - field
   * - [63:0]
     - ``addr``
   * - [71:64]
     - ``len`` (beats minus one)
   * - [77:72]
     - ``id``
   * - [79:78]
     - zero
   * - [82:80]
     - ``size``
   * - [83]
     - ``lock``
   * - [85:84]
     - ``burst``
   * - [87:86]
     - zero
   * - [91:88]
     - ``cache``
   * - [94:92]
     - ``prot``
   * - [95]
     - zero
   * - [99:96]
     - ``qos``
   * - [103:100]
     - ``region``
   * - [127:104]
     - zero

W beat and R beat
~~~~~~~~~~~~~~~~~

A data beat is 36 bytes: the 32 data bytes in AXI byte-lane order (``wdata`` or ``rdata`` bits [8k+7:8k]
are record byte ``k``), then one control word.

.. list-table:: Data beat (36 bytes)
   :header-rows: 1

   * - bytes
     - W beat
     - R beat
   * - 0 to 31
     - ``wdata``
     - ``rdata``
   * - 32 to 35
     - ``wstrb`` (bit ``k`` for data byte ``k``)
     - bits [5:0] ``rid``, [7:6] ``rresp``, [8] ``rlast``, [31:9] zero

A W beat carries no ID and no last flag. The receiver takes both from the descriptor in front of it: AXI4
keeps W beats in AW order, and ``len`` gives the number of beats.

B response
~~~~~~~~~~

.. list-table:: B response (4 bytes)
   :header-rows: 1

   * - bits
     - field
   * - [5:0]
     - ``bid``
   * - [7:6]
     - ``bresp``
   * - [31:8]
     - zero

Messages per class
------------------

.. list-table::
   :header-rows: 1

   * - class
     - content
     - message ends
   * - 0, write request
     - an address descriptor followed by the burst's ``len+1`` W beats, in AXI order
     - after ``WLAST``, or after the 16th W beat in the message
   * - 1, read request
     - one address descriptor
     - after the descriptor
   * - 2, read response
     - R beats as the manager port receives them; beats of several IDs may share a message
     - after a beat with ``rlast``, or after the 16th beat in the message
   * - 3, write response
     - one B response. B responses keep the manager port's order within an ID, and across IDs the order is
       free
     - after the record

A burst longer than 16 beats therefore spans several messages. The continuation messages of a write
request hold W beats only. A receiver parses records across message boundaries and must not rely on a
message holding one whole burst: it reads a descriptor, then exactly ``len+1`` W beats, then the next
descriptor, whatever the messages look like. The largest message is a descriptor and 16 W beats (592
bytes, 10 lines), well inside the smallest receive buffer that holds such messages (128 lines).

Closing a message at 16 beats bounds the time a partly filled line waits in the transmitter and the
buffer space one message holds. A read response message is also closed at ``rlast`` so that a burst's
last beat never waits for the next burst.

A descriptor always starts a write request message and its first W beat always follows it in the same
message. The subordinate therefore packs the two as one 13-word record group in one cycle, and the manager
parses them together, so a single-beat write passes each end in one cycle. Read requests and write
responses hold one record per message, so those two classes need no record packing across lines.

Link cost
---------

Each message costs one segment header word on the link, and a segment header is needed again where a
message continues into the next flit. For a 16-beat write burst that is 16 + 16 x 36 = 592 bytes of
message for 512 bytes of data (86%). A 16-beat read burst is 576 bytes for 512 (89%). The 32 data bytes
per beat at 480 MHz are 123 Gb/s, well below the 207 Gb/s of link payload at 16 parity, so the strobe and
control words do not limit one AXI port.

Link-down
---------

The bridge reads out and drops every line of its four receive classes while ``link_down`` is high. After
link-up each receiver drops lines until one with ``som``, so a message cut by the link-down is never
parsed. While the link is down the bridge offers no transmit lines, and a line offered but not taken when
the link went down is withdrawn.

The transmit class queues drop every line and message they hold while ``link_down`` is high, including a
message whose first lines have already been sent, and take no line. At ``init`` the packer starts again
from the first message of each empty queue, so after link-up every class starts with a line that has
``som`` set.

- The subordinate port answers every read and write outstanding at link-down, and every request it
  accepts while the link is down, with SLVERR: ``len+1`` R beats with ``rlast`` on the last, or one B
  after the last W beat. Responses already delivered for part of a burst count, and only the remaining
  beats are generated. The link-down level of the accepting cycle decides, so a request accepted in the
  cycle of the link-down gets SLVERR and one accepted in the first cycle of link-up is sent.
- After link-up the subordinate accepts no new read until every read answered with SLVERR has been
  answered in full, and the same holds for writes, so a late response of the old link never meets a new
  request. When none is left, requests are accepted from the first cycle of link-up.
- The manager port completes every burst it has issued, where a write request descriptor counts as
  issued once the bridge has parsed it. The W beats it has not received are sent with ``wstrb`` zero and
  zero data. Responses of transactions issued before the link-down are read and dropped. After link-up it
  takes no new request from the link until those transactions have all completed.

Outstanding transactions
------------------------

The subordinate port accepts up to 32 reads and 32 writes. A transaction counts from its address handshake
until its ``rlast`` or B handshake on the port, so responses waiting in the output stage count too. The
manager port issues only what the peer's subordinate sent, so it has at most 32 of each outstanding as
well. Responses are tracked in one list per ID, which keeps the SLVERR answers at link-down in issue
order within each ID.
