"""Cycle harness around dbp_loop: drives the ports, runs the reference in the order the
specification gives, and compares every output and the whole table each cycle."""

from collections import Counter
from dataclasses import dataclass

from cocotb.triggers import FallingEdge, RisingEdge

from loop_ports import (
    BTB_LOOKUP_BITS,
    CFI_COND,
    ENTRY_FIELDS,
    RESTORE_BITS,
    UPDATE_BITS,
    pack_btb_lookup,
    pack_restore,
    pack_update,
    unpack_counts,
    unpack_entries,
    unpack_loop_s2,
)
from loop_ref import ENTRIES, LoopPredictor, SlotPrediction, TrainSlot, branch_pc, loop_tag


class Mismatch(AssertionError):
    pass


@dataclass(frozen=True)
class Lookup:
    start_pc: int
    slots: tuple
    third: bool = False
    enabled: bool = True


@dataclass(frozen=True)
class Final:
    update: tuple
    taken: tuple


@dataclass(frozen=True)
class Restore:
    idx: int
    offset: int
    kind: int
    taken: bool
    voided: bool


@dataclass
class CycleInputs:
    s1: Lookup | None = None
    s2: Final | None = None
    s3_idx: int | None = None
    restore: Restore | None = None
    commit: object = None
    sweep: bool = False


def tage_direction(update, position, offset):
    """The slot's TAGE prediction, which is the bimodal direction for a block with TAGE disabled."""
    if update.tage_enabled:
        return bool(update.tage_taken[position])
    return update.bim_ctrs[offset] >= 2


def confirmed_slots(update):
    """Conditional slots of a commit that train: valid, at or below the end offset, and with
    their cond_mask bit set. The outcome is taken when the taken CFI sits at the slot. A commit
    with training off, or of a block with the loop disabled, trains no slot."""
    slots = []
    if not (update.train and update.loop_enabled):
        return slots
    for position, slot in enumerate(update.btb_slots):
        if not (slot.valid and slot.kind == CFI_COND):
            continue
        if slot.offset > update.end_offset or not (update.cond_mask >> slot.offset) & 1:
            continue
        slots.append(
            TrainSlot(
                tag=loop_tag(branch_pc(update.start_pc, slot.offset)),
                outcome=update.cfi_valid and update.cfi_offset == slot.offset,
                used=bool(update.used[position]),
                loop_taken=bool(update.loop_taken[position]),
                tage_taken=tage_direction(update, position, slot.offset),
            )
        )
    return slots


class LoopHarness:
    def __init__(self, dut, log):
        self.dut = dut
        self.log = log
        self.model = LoopPredictor()
        self.cycle_count = 0
        self.cover = Counter()
        self.checkpoints = {}
        self._clear_pipeline()
        for port, width in (("btb_loop_s1_i", BTB_LOOKUP_BITS), ("ftq_loop_restore_i", RESTORE_BITS),
                            ("ftq_loop_u1_i", UPDATE_BITS)):
            actual = len(getattr(dut, port))
            if actual != width:
                raise Mismatch(f"{port} is {actual} bits, the bench packs {width}")

    def _clear_pipeline(self):
        self.s1_prev = None
        self.s2_snapshot = None
        self.restore_next = None
        self.commit_prev = None
        self.u1_view_prev = None
        self.expect_pred = None
        self.expect_alloc = 0
        self.cover_restore_now = False

    # Driving

    def idle_inputs(self):
        dut = self.dut
        dut.sweep_busy_i.value = 0
        dut.pred_loop_s1_valid_i.value = 0
        dut.pred_loop_s1_pc_i.value = 0
        dut.btb_loop_s1_i.value = 0
        dut.pred_loop_s2_valid_i.value = 0
        dut.pred_loop_s2_update_i.value = 0
        dut.pred_loop_s2_taken_i.value = 0
        dut.pred_loop_s3_valid_i.value = 0
        dut.pred_loop_s3_idx_i.value = 0
        dut.ftq_loop_read_valid_i.value = 0
        dut.ftq_loop_read_idx_i.value = 0
        dut.ftq_loop_restore_i.value = 0
        dut.ftq_loop_u1_i.value = 0

    async def reset(self, cycles=3):
        self.log(f"cycle {self.cycle_count}: reset for {cycles} cycles")
        self.idle_inputs()
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.cycle_count += 1
        self.dut.rst_ni.value = 1
        self.model = LoopPredictor()
        self.checkpoints = {}
        self._clear_pipeline()
        self.check_state()

    def drive(self, inputs):
        dut = self.dut
        self.idle_inputs()
        dut.sweep_busy_i.value = int(inputs.sweep)
        if inputs.s1 is not None:
            # A block with the loop disabled keeps its PC and slots on the ports, with valid low
            dut.pred_loop_s1_valid_i.value = int(inputs.s1.enabled)
            dut.pred_loop_s1_pc_i.value = inputs.s1.start_pc
            dut.btb_loop_s1_i.value = pack_btb_lookup(inputs.s1.slots, inputs.s1.third)
        if inputs.s2 is not None:
            dut.pred_loop_s2_valid_i.value = 1
            dut.pred_loop_s2_update_i.value = sum(int(bit) << slot for slot, bit in enumerate(inputs.s2.update))
            dut.pred_loop_s2_taken_i.value = sum(int(bit) << slot for slot, bit in enumerate(inputs.s2.taken))
        if inputs.s3_idx is not None:
            dut.pred_loop_s3_valid_i.value = 1
            dut.pred_loop_s3_idx_i.value = inputs.s3_idx
        if inputs.restore is not None:
            dut.ftq_loop_read_valid_i.value = 1
            dut.ftq_loop_read_idx_i.value = inputs.restore.idx
        # The queue hands over last cycle's redirect for the restore
        if self.restore_next is not None:
            _, r = self.restore_next
            dut.ftq_loop_restore_i.value = pack_restore(1, r.idx, r.offset, r.kind, r.taken, r.voided)
        if inputs.commit is not None:
            dut.ftq_loop_u1_i.value = pack_update(inputs.commit)

    # Reference, in the order of one cycle: s2 update, s1 lookup, restore, u2, sweep

    def apply(self, inputs):
        model = self.model
        lookup = None

        if self.restore_next is not None:
            if inputs.s1 is not None or inputs.s2 is not None:
                raise Mismatch("bench drove s1 or s2 in a restore cycle")
            checkpoint, restore = self.restore_next
            model.restore(checkpoint, restore.offset, restore.kind == CFI_COND, restore.taken,
                          restore.voided)
            self.cover["restore"] += 1
            applied = [slot for slot in checkpoint.slots if slot.hit and not restore.voided
                       and (slot.offset < restore.offset
                            or (slot.offset == restore.offset and restore.kind == CFI_COND))]
            self.cover["restore_applied_slots"] += len(applied)
        self.restore_next = None

        snapshot = None
        if inputs.s2 is not None:
            if self.s1_prev is None:
                raise Mismatch("bench drove s2 with no s1 lookup in the cycle before")
            preds, offsets = self.s1_prev
            snapshot = model.snapshot(preds, offsets)
            model.predict_update(preds, inputs.s2.update, inputs.s2.taken)
            for slot, pred in enumerate(preds):
                if pred.hit and inputs.s2.update[slot]:
                    self.cover["s2_update"] += 1
                    if pred.confident:
                        self.cover["s2_confident_update"] += 1

        if inputs.s3_idx is not None:
            if self.s2_snapshot is None:
                raise Mismatch("bench drove s3 with no s2 block in the cycle before")
            self.checkpoints[inputs.s3_idx] = self.s2_snapshot
        self.s2_snapshot = snapshot

        if inputs.s1 is not None and inputs.s1.enabled:
            slots = [(slot.valid, slot.offset, slot.kind) for slot in inputs.s1.slots]
            lookup = model.lookup(inputs.s1.start_pc, slots)
            self.expect_pred = lookup
            self.s1_prev = (lookup, [slot.offset for slot in inputs.s1.slots])
            for pred in lookup:
                if pred.hit:
                    self.cover["s1_hit"] += 1
                    if pred.confident:
                        self.cover["s1_confident"] += 1
        elif inputs.s1 is not None:
            # The loop is disabled for the block: both slots miss
            lookup = [SlotPrediction(), SlotPrediction()]
            self.expect_pred = None
            self.s1_prev = (lookup, [slot.offset for slot in inputs.s1.slots])
            slots = [(slot.valid, slot.offset, slot.kind) for slot in inputs.s1.slots]
            if any(pred.hit for pred in model.lookup(inputs.s1.start_pc, slots)):
                self.cover["disabled_would_hit"] += 1
            self.cover["disabled_lookups"] += 1
        else:
            self.expect_pred = None
            self.s1_prev = None

        if inputs.restore is not None:
            if inputs.restore.idx not in self.checkpoints:
                raise Mismatch(f"bench restores entry {inputs.restore.idx}, never written")
            self.restore_next = (self.checkpoints[inputs.restore.idx], inputs.restore)

        # The table as the u1 search sees it, before this cycle's u2
        u1_view = None
        if inputs.commit is not None:
            u1_view = [model.find(slot.tag) for slot in confirmed_slots(inputs.commit)]
            if not inputs.commit.train:
                self.cover["untrained_commits"] += 1
            elif not inputs.commit.loop_enabled:
                self.cover["loop_disabled_commits"] += 1
            elif not inputs.commit.tage_enabled:
                self.cover["tage_disabled_commits"] += 1

        allocated = []
        if self.commit_prev is not None:
            train = confirmed_slots(self.commit_prev)
            hits_before = [model.find(slot.tag) for slot in train]
            if hits_before != self.u1_view_prev:
                self.cover["forward_changed_hit"] += 1
            allocated = model.train(train)
            if allocated and not self.commit_prev.tage_enabled:
                self.cover["tage_disabled_allocations"] += 1
            self.cover["trained_slots"] += len(train)
            self.cover["train_hits"] += sum(idx is not None for idx in hits_before)
            self.cover["allocations"] += len(allocated)
            if len(allocated) == 2:
                self.cover["double_allocation"] += 1
            if allocated and self.cover_restore_now:
                self.cover["restore_meets_alloc"] += 1
        self.commit_prev = inputs.commit
        self.u1_view_prev = u1_view
        # The count follows one cycle after u2, so it is seen right after this edge
        self.expect_alloc = 0 if inputs.sweep else len(allocated)

        if inputs.sweep:
            model.sweep()
            self.cover["sweep_cycles"] += 1
        return lookup

    # One clock cycle: drive at the falling edge, check at the next one

    async def cycle(self, inputs):
        self.cover_restore_now = self.restore_next is not None
        self.drive(inputs)
        lookup = self.apply(inputs)
        await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)
        self.cycle_count += 1
        self.check_outputs()
        self.check_state()
        return lookup

    # Checks

    def check_outputs(self):
        actual = unpack_loop_s2(int(self.dut.loop_pred_s2_o.value))
        if self.expect_pred is None:
            # No lookup: both slots miss, and the other fields do not matter
            if any(pred.hit for pred in actual):
                raise Mismatch(f"cycle {self.cycle_count}: loop_pred_s2_o {actual} without a lookup, expected a miss")
        elif actual != list(self.expect_pred):
            raise Mismatch(f"cycle {self.cycle_count}: loop_pred_s2_o {actual}, expected {self.expect_pred}")
        alloc = int(self.dut.loop_alloc_o.value)
        if alloc != self.expect_alloc:
            raise Mismatch(f"cycle {self.cycle_count}: loop_alloc_o {alloc}, expected {self.expect_alloc}")
        self.cover["output_checks"] += 1

    def check_state(self):
        entries = unpack_entries(int(self.dut.u_train.entry_q.value))
        counts = unpack_counts(int(self.dut.spec_q.value))
        for idx in range(ENTRIES):
            expected = self.model.entries[idx]
            actual = entries[idx]
            if bool(actual["valid"]) != expected.valid:
                raise Mismatch(
                    f"cycle {self.cycle_count}: entry {idx} valid {actual['valid']}, expected {int(expected.valid)}"
                )
            if expected.valid:
                for name, _ in ENTRY_FIELDS:
                    if actual[name] != int(getattr(expected, name)):
                        raise Mismatch(
                            f"cycle {self.cycle_count}: entry {idx} {name} {actual[name]}, "
                            f"expected {int(getattr(expected, name))}"
                        )
            if counts[idx] != expected.spec:
                raise Mismatch(
                    f"cycle {self.cycle_count}: entry {idx} speculative count {counts[idx]}, expected {expected.spec}"
                )
        valid = sum(entry.valid for entry in self.model.entries)
        self.cover["state_checks"] += 1
        self.cover["max_valid"] = max(self.cover["max_valid"], valid)
        self.cover["max_conf_entries"] = max(
            self.cover["max_conf_entries"],
            sum(entry.valid and entry.conf == 3 for entry in self.model.entries),
        )
