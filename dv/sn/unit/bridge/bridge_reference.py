# ============================================================================
# bridge_reference.py : input bridge rules for the unit tests
# ============================================================================

from dataclasses import dataclass

DEPTH = 8


@dataclass
class Sent:
    """A valid word sampled at an sn_in_clk edge."""

    time: int
    index: int
    sop: int
    data: int
    packet: int
    position: int


@dataclass
class Received:
    """A valid word presented on the bus after a clk edge."""

    time: int
    sop: int
    mark: int
    data: int


class WriteRules:
    """Input side of the bridge as the datasheet states it.

    A word that meets a full FIFO is dropped with the rest of its packet, and
    the next start of packet that is written carries the overflow marker.
    After a reset the input waits for a start of packet.
    """

    def __init__(self):
        self.dropping = True
        self.marker = False

    def take(self, sop, room):
        """Return (written, mark) for one valid word."""
        if not sop and self.dropping:
            return False, 0
        if not room:
            self.dropping = True
            self.marker = True
            return False, 0
        mark = 0
        if sop:
            mark = int(self.marker)
            self.dropping = False
            self.marker = False
        return True, mark


# ============================================================================
# Checks on a whole run
# ============================================================================
def match(sent, received):
    """Map every received word to the sent word with the same data.

    The data of every sent word in a run is unique, so a word that maps to no
    sent word was made up by the bridge.
    """
    by_data = {word.data: word for word in sent}
    if len(by_data) != len(sent):
        raise ValueError("test sent a data value twice")
    errors = []
    matched = []
    for word in received:
        source = by_data.get(word.data)
        if source is None:
            errors.append(f"word 0x{word.data:x} at {word.time} ps was never sent")
            continue
        if source.sop != word.sop:
            errors.append(f"word 0x{word.data:x} changed its sop bit")
        matched.append((source, word))
    return matched, errors


def check_order(matched):
    """Words leave in order, each once, and a packet keeps a prefix of its words."""
    errors = []
    last = -1
    kept = {}
    for source, word in matched:
        if source.index <= last:
            errors.append(f"word {source.index} at {word.time} ps repeated or out of order")
        last = max(last, source.index)
        expected = kept.get(source.packet, 0)
        if source.position != expected:
            errors.append(
                f"packet {source.packet} lost word {expected} but word {source.position} "
                f"arrived at {word.time} ps"
            )
        kept[source.packet] = source.position + 1
    return errors


def check_marks(sent, matched):
    """Without a reset, a start of packet is marked exactly when the input
    lost a word since the previous start of packet that was written."""
    errors = []
    delivered = {source.index for source, _ in matched}
    previous = -1
    for source, word in matched:
        if word.mark and not word.sop:
            errors.append(f"marker on word 0x{word.data:x}, which is not a start of packet")
        if not word.sop:
            continue
        lost = any(
            index not in delivered for index in range(previous + 1, source.index)
        )
        if word.mark != int(lost):
            errors.append(
                f"start of packet {source.packet} mark {word.mark}, expected {int(lost)}"
            )
        previous = source.index
    return errors


def check_reset(sent, matched, closed_from, closed_until, stop_after, reopen):
    """Rules of one reset of either side.

    Words sampled in [closed_from, closed_until) are never delivered. A word
    sampled before closed_from is not delivered after stop_after. Every packet
    whose start of packet is sampled at or after reopen arrives whole, and a
    packet that starts in [closed_until, reopen) arrives whole or not at all.
    """
    errors = []
    delivered = {source.index: word for source, word in matched}
    for source, word in matched:
        if closed_from <= source.time < closed_until:
            errors.append(f"word {source.index} sampled in reset at {source.time} ps delivered")
        if source.time < closed_from and word.time > stop_after:
            errors.append(
                f"word {source.index} from before the reset delivered at {word.time} ps"
            )

    packets = {}
    for word in sent:
        packets.setdefault(word.packet, []).append(word)
    for packet, words in packets.items():
        start = words[0]
        if not start.sop or start.time < closed_until:
            continue
        arrived = [word.index in delivered for word in words]
        if start.time >= reopen and not all(arrived):
            errors.append(f"packet {packet} sampled from {start.time} ps after reopening lost words")
        elif any(arrived) and not all(arrived):
            errors.append(f"packet {packet} sampled from {start.time} ps arrived in part")
    return errors
