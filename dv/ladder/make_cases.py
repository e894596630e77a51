#!/usr/bin/env python3
"""Write the ladder testbench cases with expected outcomes from the reference model."""

import argparse
import dataclasses
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from pgh_model import ladder  # noqa: E402
from pgh_model.ladder import BchStatus, DecodeStatus, ReadStatus, Status  # noqa: E402

NUM_PARTITIONS = 8
NUM_CHANNELS = 8
NUM_STEPS = 10


@dataclasses.dataclass
class StepOutcome:
    """What the channel, engine and BCH models report for one step of one codeword."""
    read_status: int = ReadStatus.OK
    zero_count: int = 9000
    decode_status: int = DecodeStatus.FAILED
    iterations: int = 0
    corrected: int = 0
    bch_status: int = BchStatus.FAILED
    bch_count: int = 0


@dataclasses.dataclass
class Finish:
    status: int
    step: int
    iterations: int = 0
    ldpc_corrected: int = 0
    bch_corrected: int = 0
    refresh: bool = False
    sector_follows: bool = False
    erased_fill: bool = False
    reason_step: bool = False
    reason_corrected: bool = False


def with_refresh(finish, settings):
    """Refresh flag and reasons of a finished read, by the model's threshold rule."""
    reasons = ladder.refresh_reasons(finish.status, finish.step, finish.ldpc_corrected, settings)
    finish.reason_step, finish.reason_corrected = reasons[0], reasons[1]
    finish.refresh = any(reasons)
    return finish


def run_ladder(settings, outcomes, channel, codeword, destination):
    """Walk one codeword up the model's ladder: (finish, [(step, kind, offset)])."""
    if not ladder.descriptor_valid(channel, codeword, destination):
        return with_refresh(Finish(Status.DESCRIPTOR_ERROR, ladder.STEP_HARD), settings), []
    step = ladder.STEP_HARD
    path = []
    while True:
        path.append((step, int(ladder.read_kind(step)), ladder.read_offset(step, settings)))
        outcome = outcomes[step]
        status = ladder.read_verdict(step, outcome.read_status, outcome.zero_count, settings)
        if status is not None:
            finish = Finish(status, step, erased_fill=status == Status.ERASED)
            return with_refresh(finish, settings), path
        bch_status = outcome.bch_status
        if outcome.decode_status in (DecodeStatus.FAILED, DecodeStatus.MEMORY_ERROR):
            bch_status = BchStatus.CORRECTED
        status, following = ladder.decode_outcome(step, outcome.decode_status, bch_status,
                                                  settings)
        if status == Status.OK:
            finish = Finish(status, step, outcome.iterations, outcome.corrected,
                            outcome.bch_count, sector_follows=True)
            return with_refresh(finish, settings), path
        if status == Status.UNCORRECTABLE:
            return with_refresh(Finish(status, step, sector_follows=True), settings), path
        if status is not None:
            return with_refresh(Finish(status, step), settings), path
        step = following


def settings_line(partition, enable, base, size, quota, reserve, settings):
    fields = [partition, int(enable), base, size, quota, reserve, settings.erased_threshold,
              settings.retry_count, int(settings.soft_enable), settings.refresh_step,
              settings.refresh_corrected, settings.base_offset, settings.soft_offset]
    fields += list(settings.retry_offset)
    return "config " + " ".join(str(f) for f in fields)


def make_settings(rng, retry_count, soft_enable, refresh_step=0, refresh_corrected=0,
                  erased_threshold=40):
    return ladder.LadderSettings(
        retry_count=retry_count,
        soft_enable=soft_enable,
        erased_threshold=erased_threshold,
        refresh_step=refresh_step,
        refresh_corrected=refresh_corrected,
        base_offset=rng.randrange(32),
        soft_offset=rng.randrange(32),
        retry_offset=[rng.randrange(32) for _ in range(ladder.NUM_RETRIES)],
    )


def failing_step(rng):
    """Outcome of a step that fails in LDPC or in BCH."""
    if rng.random() < 0.7:
        return StepOutcome(zero_count=rng.randrange(5000, 9500),
                                  decode_status=DecodeStatus.FAILED)
    return StepOutcome(zero_count=rng.randrange(5000, 9500),
                              decode_status=DecodeStatus.CONVERGED,
                              iterations=rng.randrange(1, 9),
                              corrected=rng.randrange(0, 3000),
                              bch_status=BchStatus.FAILED)


def passing_step(rng):
    return StepOutcome(zero_count=rng.randrange(5000, 9500),
                              decode_status=DecodeStatus.CONVERGED,
                              iterations=rng.randrange(1, 21),
                              corrected=rng.randrange(0, 3000),
                              bch_status=BchStatus.CORRECTED,
                              bch_count=rng.randrange(0, 9))


def raw_step(rng):
    return StepOutcome(zero_count=rng.randrange(5000, 9500),
                              decode_status=DecodeStatus.RAW,
                              bch_status=BchStatus.RAW)


def script(rng, success_step=None):
    """Per-step outcomes; the codeword first succeeds at success_step (None: never)."""
    outcomes = [failing_step(rng) for _ in range(NUM_STEPS - 1)] + [raw_step(rng)]
    if success_step is not None and success_step < 9:
        outcomes[success_step] = passing_step(rng)
    return outcomes


class CaseWriter:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.tag = 1
        self.settings = {}
        self.summary = {}

    def test(self, name, watchdog, hold_partition=0, hold_cycles=0, reset_at=0):
        self.lines.append(f"test {name} {watchdog} {hold_partition} {hold_cycles} {reset_at}")
        self.name = name
        self.summary[name] = {}

    def config(self, partition, settings, base, size, quota=2, reserve=1, enable=True):
        self.settings[partition] = settings
        self.lines.append(settings_line(partition, enable, base, size, quota, reserve, settings))

    def apply(self, partition, settings, base, size, quota=2, reserve=1):
        """Settings that the testbench applies once the partition has drained."""
        self.settings[partition] = settings
        line = settings_line(partition, True, base, size, quota, reserve, settings)
        self.lines.append(line.replace("config", "apply", 1))

    def desc(self, partition, outcomes, channel=None, patrol=False, malformed=None,
             after_reset=False, late_memory_error=False):
        rng = self.rng
        channel = rng.randrange(NUM_CHANNELS) if channel is None else channel
        codeword = rng.randrange(8)
        destination = rng.randrange(1 << 27) * 16
        if malformed == "channel":
            channel = rng.randrange(8, 16)
        elif malformed == "codeword":
            codeword = rng.randrange(8, 16)
        elif malformed == "alignment":
            destination += rng.randrange(1, 16)
        finish, path = run_ladder(self.settings[partition], outcomes, channel, codeword,
                                  destination)
        if late_memory_error:
            # The descriptor word breaks after the last read was issued, so only the address
            # lookup of the refresh request finds it. The sector has already streamed.
            finish.status = Status.MEMORY_ERROR
            finish.refresh = finish.reason_step = finish.reason_corrected = False
        fields = [int(patrol), partition, channel, codeword, rng.randrange(8),
                  rng.randrange(4096), rng.randrange(1024), self.tag, destination,
                  int(after_reset)]
        self.tag += 1
        for o in outcomes:
            fields += [int(o.read_status), o.zero_count, int(o.decode_status), o.iterations,
                       o.corrected, int(o.bch_status), o.bch_count]
        fields.append(len(path))
        for step, kind, offset in path:
            fields += [step, kind, offset]
        fields += [int(finish.status), finish.step, finish.iterations, finish.ldpc_corrected,
                   finish.bch_corrected, int(finish.refresh), int(finish.sector_follows),
                   int(finish.erased_fill), int(finish.reason_step), int(finish.reason_corrected)]
        self.lines.append("desc " + " ".join(str(f) for f in fields))
        key = (int(finish.status), finish.step)
        self.summary[self.name][key] = self.summary[self.name].get(key, 0) + 1


def ladder_settings(rng):
    """Eight partitions covering the step sequences."""
    return [
        make_settings(rng, 0, False),
        make_settings(rng, 3, False),
        make_settings(rng, 7, True),
        make_settings(rng, 2, True, refresh_step=2),
        make_settings(rng, 7, False, refresh_corrected=1500),
        make_settings(rng, 0, True),
        make_settings(rng, 5, True, refresh_step=8, refresh_corrected=2500),
        make_settings(rng, 1, False),
    ]


def valid_steps(settings):
    steps = [0] + list(range(1, settings.retry_count + 1))
    if settings.soft_enable:
        steps.append(8)
    return steps


def write_ladder_steps(writer, rng):
    writer.test("ladder_steps", 400000)
    settings = ladder_settings(rng)
    for p in range(NUM_PARTITIONS):
        writer.config(p, settings[p], base=15 * p, size=15)
    for _ in range(40):
        for p in range(NUM_PARTITIONS):
            steps = valid_steps(settings[p])
            choice = rng.random()
            if choice < 0.35:
                success = 0
            elif choice < 0.8:
                success = rng.choice(steps)
            else:
                success = None
            writer.desc(p, script(rng, success))


def write_errors(writer, rng):
    writer.test("errors", 300000)
    settings = ladder_settings(rng)
    for p in range(NUM_PARTITIONS):
        writer.config(p, settings[p], base=15 * p, size=15)
    for _ in range(24):
        for p in range(NUM_PARTITIONS):
            steps = valid_steps(settings[p]) + [9]
            outcomes = script(rng, rng.choice(steps + [None]))
            kind = rng.randrange(9)
            if kind == 0:
                outcomes[0].zero_count = rng.randrange(0, settings[p].erased_threshold + 1)
            elif kind == 1:
                outcomes[0].zero_count = settings[p].erased_threshold + 1
            elif kind == 2:
                outcomes[rng.choice(steps)].read_status = ReadStatus.CHANNEL_ERROR
            elif kind == 3:
                outcomes[rng.choice(steps)].read_status = ReadStatus.MEMORY_ERROR
            elif kind == 4:
                outcomes[rng.choice(steps)].decode_status = DecodeStatus.MEMORY_ERROR
            elif kind == 5:
                step = rng.choice(steps)
                if step != 9:
                    outcomes[step].decode_status = DecodeStatus.CONVERGED
                outcomes[step].bch_status = BchStatus.MEMORY_ERROR
            elif kind == 6:
                writer.desc(p, outcomes, malformed=rng.choice(["channel", "codeword",
                                                               "alignment"]))
                continue
            elif kind == 7:
                # A low zero count after step 0 is not an erased page
                outcomes[rng.choice(steps[1:] or [9])].zero_count = 0
            writer.desc(p, outcomes)


def write_quota_share(writer, rng):
    writer.test("quota_share", 400000, hold_partition=0, hold_cycles=3000)
    for p in range(NUM_PARTITIONS):
        writer.config(p, make_settings(rng, 2, False), base=15 * p, size=15,
                      quota=1 if p == 0 else 4, reserve=1 if p < 2 else 0, enable=p < 2)
    for k in range(24):
        writer.desc(0, script(rng, 0), channel=3)
        writer.desc(1, script(rng, rng.choice([0, 0, 1, 2])), channel=3)


def write_bind_wait(writer, rng):
    # Partition 0's loads are held back while it binds up to 16 minus the other reserves, so
    # the other partitions' reads beyond their reserves wait at their first beat for a buffer
    writer.test("bind_wait", 400000, hold_partition=0, hold_cycles=3000)
    settings = ladder_settings(rng)
    for p in range(NUM_PARTITIONS):
        writer.config(p, settings[p], base=15 * p, size=15, quota=12 if p == 0 else 4,
                      reserve=0 if p == 0 else 1)
    for k in range(10):
        for p in range(NUM_PARTITIONS):
            steps = valid_steps(settings[p])
            writer.desc(p, script(rng, rng.choice(steps + [None])))
            if p == 0:
                writer.desc(p, script(rng, 0))


def write_erased_burst(writer, rng):
    writer.test("erased_burst", 200000)
    for p in range(NUM_PARTITIONS):
        writer.config(p, make_settings(rng, 3, True), base=4 * p, size=4,
                      quota=2, reserve=0, enable=p == 2)
    settings = writer.settings[2]
    for k in range(20):
        outcomes = script(rng, 0)
        if k % 2 == 0:
            outcomes[0].zero_count = rng.randrange(0, settings.erased_threshold + 1)
        else:
            outcomes[0].read_status = ReadStatus.CHANNEL_ERROR
        writer.desc(2, outcomes, channel=rng.randrange(2))
    for k in range(8):
        writer.desc(2, script(rng, rng.choice([0, 1, 8])), channel=rng.randrange(2))


def write_patrol(writer, rng):
    writer.test("patrol", 400000)
    settings = ladder_settings(rng)
    for p in range(NUM_PARTITIONS):
        writer.config(p, settings[p], base=15 * p, size=15)
    for k in range(12):
        for p in range(NUM_PARTITIONS):
            steps = valid_steps(settings[p])
            writer.desc(p, script(rng, rng.choice(steps + [None])))
            if k % 2 == 0:
                outcomes = script(rng, rng.choice(steps + [None]))
                if k == 4:
                    outcomes[0].zero_count = 0
                writer.desc(p, outcomes, patrol=True)


def write_reset(writer, rng):
    writer.test("reset", 300000, reset_at=2500)
    settings = ladder_settings(rng)
    for p in range(NUM_PARTITIONS):
        writer.config(p, settings[p], base=15 * p, size=15)
    for after_reset in (False, True):
        for k in range(10):
            for p in range(NUM_PARTITIONS):
                steps = valid_steps(settings[p])
                writer.desc(p, script(rng, rng.choice(steps + [None])), after_reset=after_reset)
            if k % 3 == 0:
                writer.desc(k % NUM_PARTITIONS, script(rng, 0), patrol=True,
                            after_reset=after_reset)


def write_scrub_race(writer, rng):
    writer.test("scrub_race", 100000)
    for p in range(NUM_PARTITIONS):
        writer.config(p, make_settings(rng, 1, False), base=16 * p, size=16, enable=p == 0)
    for _ in range(3):
        writer.desc(0, script(rng, 0), channel=0)


def write_ram_errors(writer, rng):
    writer.test("ram_errors", 100000)
    for p in range(NUM_PARTITIONS):
        writer.config(p, make_settings(rng, 2, True), base=16 * p, size=16, enable=p == 0)
    for k in range(6):
        outcomes = script(rng, rng.choice([0, 1, 8]))
        if k == 1:
            # The testbench breaks this descriptor's RAM word, which the model sees as a
            # memory error on the first read
            outcomes[0].read_status = ReadStatus.MEMORY_ERROR
        writer.desc(0, outcomes, channel=1)


def write_channel_share(writer, rng):
    writer.test("channel_share", 200000)
    partitions = (1, 2, 5)
    for p in range(NUM_PARTITIONS):
        writer.config(p, make_settings(rng, 2, False), base=15 * p, size=15,
                      quota=4, reserve=0, enable=p in partitions)
    for _ in range(30):
        for p in partitions:
            writer.desc(p, script(rng, rng.choice([0, 0, 0, 1])), channel=6)


def write_refresh_error(writer, rng):
    writer.test("refresh_error", 100000)
    for p in range(NUM_PARTITIONS):
        writer.config(p, make_settings(rng, 0, False), base=16 * p, size=16, enable=p == 0)
    for k in range(2):
        writer.desc(0, script(rng, None), channel=2, late_memory_error=k == 0)


def write_region_apply(writer, rng):
    # Partition 0 drains with its ring at context 5 and takes a region of three contexts,
    # partition 2 drains at context 3 of 4 and takes a region of six, and partition 1 keeps
    # reading on the contexts just past partition 0's old region throughout
    writer.test("region_apply", 300000)
    for p in range(NUM_PARTITIONS):
        writer.config(p, make_settings(rng, 3, True), base=(0, 8, 16)[p] if p < 3 else 0,
                      size=(8, 8, 4)[p] if p < 3 else 0, quota=3, reserve=0, enable=p < 3)
    for k in range(5):
        writer.desc(0, script(rng, rng.choice([0, 1, 8])))
        writer.desc(1, script(rng, rng.choice([0, 3, 8, None])))
        if k < 3:
            writer.desc(2, script(rng, rng.choice([0, 2])))
    for k in range(24):
        writer.desc(1, script(rng, rng.choice([0, 1, 8, None])))
    writer.apply(0, make_settings(rng, 1, True), base=0, size=3, quota=3, reserve=0)
    writer.apply(2, make_settings(rng, 7, False), base=16, size=6, quota=3, reserve=0)

    # Post these while admission is paused for the apply
    for k in range(9):
        writer.desc(0, script(rng, rng.choice([0, 1, 8, None])), after_reset=True)
        writer.desc(2, script(rng, rng.choice([0, 4, 7, None])), after_reset=True)
        writer.desc(1, script(rng, rng.choice([0, 2])), after_reset=True)


def write_region_move(writer, rng):
    # Partition 0 drains at context 5 of 8 and moves to contexts 24 to 31, where it must go on
    # at context 29. Partition 2 drains at context 2 of 4 and moves to contexts 40 to 45, where
    # it must go on at context 42. Partition 1 keeps reading between them throughout.
    writer.test("region_move", 300000)
    for p in range(NUM_PARTITIONS):
        writer.config(p, make_settings(rng, 3, True), base=(0, 8, 16)[p] if p < 3 else 0,
                      size=(8, 8, 4)[p] if p < 3 else 0, quota=3, reserve=0, enable=p < 3)
    for k in range(5):
        writer.desc(0, script(rng, rng.choice([0, 1, 8])))
        writer.desc(1, script(rng, rng.choice([0, 3, 8, None])))
        if k < 2:
            writer.desc(2, script(rng, rng.choice([0, 2])))
    for k in range(24):
        writer.desc(1, script(rng, rng.choice([0, 1, 8, None])))
    writer.apply(0, make_settings(rng, 1, True), base=24, size=8, quota=3, reserve=0)
    writer.apply(2, make_settings(rng, 7, False), base=40, size=6, quota=3, reserve=0)

    # Post these while admission is paused for the apply
    for k in range(9):
        writer.desc(0, script(rng, rng.choice([0, 1, 8, None])), after_reset=True)
        writer.desc(2, script(rng, rng.choice([0, 4, 7, None])), after_reset=True)
        writer.desc(1, script(rng, rng.choice([0, 2])), after_reset=True)


def write_region_edge(writer, rng):
    # Partition 0 drains at context 5 and takes a region of exactly five contexts, so that its
    # first descriptor after the apply, which waits at the admission, must go to context 0.
    # Partition 1 reads before the apply only, so that nothing else waits in that cycle.
    writer.test("region_edge", 300000)
    for p in range(NUM_PARTITIONS):
        writer.config(p, make_settings(rng, 3, True), base=(0, 8)[p] if p < 2 else 0,
                      size=8 if p < 2 else 0, quota=3, reserve=0, enable=p < 2)
    for k in range(5):
        writer.desc(0, script(rng, rng.choice([0, 1, 8])))
        writer.desc(1, script(rng, rng.choice([0, 3, 8, None])))
    writer.apply(0, make_settings(rng, 1, True), base=0, size=5, quota=3, reserve=0)

    # Post these while admission is paused for the apply
    for k in range(12):
        writer.desc(0, script(rng, rng.choice([0, 1, 8, None])), after_reset=True)


def write_region_wrap(writer, rng):
    # Partition 2 fills its region of four, which wraps its ring to the first context, and must
    # go on there after the region grows to six, while partition 1 keeps reading
    writer.test("region_wrap", 300000)
    for p in range(NUM_PARTITIONS):
        writer.config(p, make_settings(rng, 3, True), base=(0, 8, 16)[p] if p < 3 else 0,
                      size=(8, 8, 4)[p] if p < 3 else 0, quota=3, reserve=0, enable=0 < p < 3)
    for k in range(4):
        writer.desc(2, script(rng, rng.choice([0, 2])))
    for k in range(16):
        writer.desc(1, script(rng, rng.choice([0, 1, 8, None])))
    writer.apply(2, make_settings(rng, 7, False), base=16, size=6, quota=3, reserve=0)

    # Post these while admission is paused for the apply
    for k in range(9):
        writer.desc(2, script(rng, rng.choice([0, 4, 7, None])), after_reset=True)
        writer.desc(1, script(rng, rng.choice([0, 2])), after_reset=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/ladder/ladder_cases.txt")
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    writer = CaseWriter(rng)
    for step in (write_ladder_steps, write_errors, write_quota_share, write_bind_wait,
                 write_erased_burst,
                 write_patrol, write_reset, write_scrub_race, write_ram_errors,
                 write_channel_share, write_refresh_error, write_region_apply,
                 write_region_move, write_region_edge, write_region_wrap):
        step(writer, rng)
        name = writer.name
        count = sum(writer.summary[name].values())
        print(f"make_cases: {name}: {count} descriptors, outcomes "
              + ", ".join(f"status {s} step {t}: {n}"
                          for (s, t), n in sorted(writer.summary[name].items())))
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write("\n".join(writer.lines) + "\n")
    print(f"make_cases: wrote {len(writer.lines)} lines to {args.out}")


if __name__ == "__main__":
    main()
