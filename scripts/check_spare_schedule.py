#!/usr/bin/env python3
# =============================================================================
# check_spare_schedule.py : exhaustive check of the CW lead fill
# =============================================================================
"""Play the idle-buffer fill of a continuous-wave switch clock by clock, for
every tap, every new group delay class and every frame position of the
switch group, with the rules of the Tap Bank specification, sections 12.4
and 12.5. Exit with status 1 when a word is late, a buffer holds more than
three words or a spare read reaches past the bank depth."""

import argparse
import sys

READ_STAGE = 14
FRAME = 16
FRAMES = 8
COPY_TAPS = 8
BUFFER_WORDS = 3
BROADCAST_MAX_DELAY = 11
BANK_WORDS = 129
GROUP_DELAYS = list(range(0, 256)) + list(range(1920, 2048))
AFTER_SWITCH = 60


def phase(clock):
    return (clock - 9) % FRAME


def frame(clock):
    return ((clock - 9) // FRAME) % FRAMES


def newest_word(clock):
    return (clock - 9) // 8


def spare_owner(formed):
    """Bank and tap of the spare slot accessed in the clock after formed."""
    access = phase(formed + 1)
    if 9 <= access <= 15:
        bank, slot = 0, access - 9
    elif 1 <= access <= 7:
        bank, slot = 1, access - 1
    else:
        return None
    return bank, (slot - frame(formed + 1)) % COPY_TAPS


def fill(tap, delay, n0, lead, main_switch):
    """Return (error, largest spare lag, largest occupancy) of one switch."""
    switch = n0 + READ_STAGE
    start = switch - lead
    first = (n0 - delay - 1) // 8
    lag = (delay + 1 - tap) // FRAME if delay > BROADCAST_MAX_DELAY else None
    next_word = first
    arrived = {}
    in_flight = []
    spare_lag = 0
    end = switch + AFTER_SWITCH + FRAME

    for clock in range(start, end):
        # Read data, one word per clock into the buffer
        taken = False
        for entry in list(in_flight):
            due, word, main = entry
            if due == clock:
                in_flight.remove(entry)
                if word == next_word and (main or word <= first + 2):
                    arrived[word] = clock + 1
                    next_word += 1
                    taken = True

        # Broadcast
        if (clock - 9) % 8 == 0 and not taken:
            word = newest_word(clock)
            before = clock < switch and word <= first + 2
            after = clock >= switch and delay <= BROADCAST_MAX_DELAY
            if word == next_word and (before or after):
                arrived[word] = clock + 1
                next_word += 1

        # Spare slot of this tap, until the main slots serve the new delay
        owner = spare_owner(clock)
        if clock < n0 + main_switch and owner is not None and owner[1] == tap:
            newest = newest_word(clock)
            pending = any(word == next_word for _, word, _ in in_flight)
            if (next_word <= first + 2 and next_word % 2 == owner[0]
                    and next_word <= newest and not pending):
                spare_lag = max(spare_lag, newest // 2 - next_word // 2)
                in_flight.append((clock + 3, next_word, False))

        # Main slot with the new lag
        if lag is not None and clock >= n0 + main_switch and phase(clock) % 8 == tap:
            in_flight.append((clock + 3, newest_word(clock) - 2 * lag, True))

    for clock in range(switch - 1, switch + AFTER_SWITCH):
        word = first if clock == switch - 1 else (clock - READ_STAGE - delay) // 8
        if word not in arrived or arrived[word] > clock:
            return f"word {word} late in clock {clock}", spare_lag, 0

    occupancy = 0
    for clock in range(start, end):
        head = first if clock < switch else (clock - READ_STAGE - delay) // 8
        held = sum(1 for word, ready in arrived.items() if ready <= clock and word >= head)
        occupancy = max(occupancy, held)
    return None, spare_lag, occupancy


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lead", type=int, default=48, help="lead L in clocks")
    parser.add_argument("--main-switch", type=int, default=10,
                        help="clocks from the switch group to the first main read of the new delay")
    args = parser.parse_args()

    failures = 0
    worst_lag = 0
    worst_occupancy = 0
    base = FRAME * FRAMES * 32
    for tap in range(COPY_TAPS):
        for delay in GROUP_DELAYS:
            for n0 in range(base, base + FRAME * FRAMES):
                error, spare_lag, occupancy = fill(tap, delay, n0, args.lead, args.main_switch)
                worst_lag = max(worst_lag, spare_lag)
                worst_occupancy = max(worst_occupancy, occupancy)
                if error:
                    failures += 1
                    if failures <= 5:
                        print(f"tap {tap} delay {delay} n0 {n0}: {error}")

    print(f"lead {args.lead}, main switch {args.main_switch}: {failures} late, "
          f"largest occupancy {worst_occupancy}, largest spare lag {worst_lag}")
    bad = failures or worst_occupancy > BUFFER_WORDS or worst_lag >= BANK_WORDS
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
