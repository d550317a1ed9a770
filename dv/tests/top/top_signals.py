# Port samples and drives of the wrapper

from dataclasses import dataclass, field

from model import NO_TAKEN_CFI, BlockPred, CfiKind, Commit, ErrKind, FinalPred, Redirect
from model.control import EVENT_WIDTH, decode_events
from model.predictor import Observed
from top_memory import MemoryPorts


@dataclass(frozen=True)
class Request:
    idx: int
    start_pc: int
    end_offset: int
    taken: bool
    next_pc: int
    kind: CfiKind = CfiKind.NONE
    rvc: bool = False


@dataclass
class Sample:
    """Outputs of one cycle, read after the clock edge has settled."""

    req_valid: bool = False
    req: Request | None = None
    flush_valid: bool = False
    flush_idx: int = 0
    redirect_ready: bool = False
    commit_ready: bool = False
    apb_pready: bool = False
    apb_prdata: int = 0
    apb_pslverr: bool = False
    s0_fire: bool = False
    s0_idx: int = 0
    s2_override: bool = False
    s3_valid: bool = False
    s3_idx: int = 0
    s3_final: FinalPred | None = None
    u2_valid: bool = False
    u2_idx: int = 0
    u3_valid: bool = False
    u3_idx: int = 0
    s3_obs: Observed | None = None
    sweep_busy: bool = False
    errors: list = field(default_factory=list)
    events: dict = field(default_factory=dict)
    ras_top: int = 0
    ras_count: int = 0
    memory: object = None


@dataclass
class Drive:
    """Inputs held for one cycle."""

    req_ready: bool = False
    redirect: Redirect | None = None
    commit: Commit | None = None
    apb: dict | None = None
    memory: object = None


def final_from_fields(values):
    return FinalPred(
        start_pc=values["start_pc"],
        pred=BlockPred(
            values["next_pc"],
            values["end_offset"],
            bool(values["taken"]),
            values["hist_count"],
            values["hist_bits"],
            CfiKind(values["kind"]),
            bool(values["rvc"]),
        ),
        slot_valid=(bool(values["slot0_valid"]), bool(values["slot1_valid"])),
        slot_offset=(values["slot0_offset"], values["slot1_offset"]),
        slot_kind=(CfiKind(values["slot0_kind"]), CfiKind(values["slot1_kind"])),
        slot_taken=(bool(values["slot0_taken"]), bool(values["slot1_taken"])),
    )


APB_IDLE = {"apb_psel_i": 0, "apb_penable_i": 0, "apb_pwrite_i": 0, "apb_paddr_i": 0, "apb_pwdata_i": 0}


class Ports:
    """Reads and writes the flat ports of dbp_tb."""

    FINAL_FIELDS = [
        "start_pc",
        "next_pc",
        "end_offset",
        "taken",
        "hist_count",
        "hist_bits",
        "kind",
        "rvc",
        "slot0_valid",
        "slot0_offset",
        "slot0_kind",
        "slot0_taken",
        "slot1_valid",
        "slot1_offset",
        "slot1_kind",
        "slot1_taken",
    ]

    def __init__(self, dut):
        self.dut = dut
        self.final_handles = {name: getattr(dut, f"trace_s3_{name}_o") for name in self.FINAL_FIELDS}
        self.last_redirect = None
        self.last_commit = None
        self.last_apb = APB_IDLE
        self.memory = MemoryPorts(dut)
        width = len(dut.trace_events_o)
        if width != EVENT_WIDTH:
            raise ValueError(f"trace events are {width} bits wide, the bench decodes {EVENT_WIDTH}")

    def sample(self):
        dut = self.dut
        sample = Sample()
        sample.req_valid = bool(dut.req_valid_o.value)
        if sample.req_valid:
            sample.req = Request(
                int(dut.req_idx_o.value),
                int(dut.req_start_pc_o.value),
                int(dut.req_end_offset_o.value),
                bool(dut.req_taken_o.value),
                int(dut.req_next_pc_o.value),
                CfiKind(int(dut.req_kind_o.value)),
                bool(dut.req_rvc_o.value),
            )
        sample.flush_valid = bool(dut.flush_valid_o.value)
        if sample.flush_valid:
            sample.flush_idx = int(dut.flush_idx_o.value)
        sample.redirect_ready = bool(dut.redirect_ready_o.value)
        sample.commit_ready = bool(dut.commit_ready_o.value)
        sample.apb_pready = bool(dut.apb_pready_o.value)
        sample.apb_prdata = int(dut.apb_prdata_o.value)
        sample.apb_pslverr = bool(dut.apb_pslverr_o.value)
        sample.s0_fire = bool(dut.trace_s0_fire_o.value)
        if sample.s0_fire:
            sample.s0_idx = int(dut.trace_s0_idx_o.value)
        sample.s2_override = bool(dut.trace_s2_override_o.value)
        sample.s3_valid = bool(dut.trace_s3_valid_o.value)
        if sample.s3_valid:
            sample.s3_idx = int(dut.trace_s3_idx_o.value)
            values = {name: int(handle.value) for name, handle in self.final_handles.items()}
            sample.s3_final = final_from_fields(values)
            loop_used = int(dut.trace_s3_loop_used_o.value)
            sample.s3_obs = Observed(
                folds=int(dut.trace_s3_folds_o.value),
                itp_folds=int(dut.trace_s3_itp_folds_o.value),
                path=int(dut.trace_s3_path_o.value),
                ras_valid=bool(dut.trace_s3_ras_valid_o.value),
                ras_top=int(dut.trace_s3_ras_top_o.value),
                loop_used=(bool(loop_used & 1), bool(loop_used & 2)),
            )
        sample.u2_valid = bool(dut.trace_u2_valid_o.value)
        if sample.u2_valid:
            sample.u2_idx = int(dut.trace_u2_idx_o.value)
        sample.u3_valid = bool(dut.trace_u3_valid_o.value)
        if sample.u3_valid:
            sample.u3_idx = int(dut.trace_u3_idx_o.value)
        sample.sweep_busy = bool(dut.trace_sweep_busy_o.value)
        sample.errors = []
        if dut.trace_err_redirect_valid_o.value:
            sample.errors.append((ErrKind.REDIRECT_IDX, int(dut.trace_err_redirect_idx_o.value)))
        if dut.trace_err_commit_valid_o.value:
            sample.errors.append((ErrKind.COMMIT_IDX, int(dut.trace_err_commit_idx_o.value)))
        events = int(dut.trace_events_o.value)
        if events:
            sample.events = {name: count for name, count in decode_events(events).items() if count}
        sample.ras_top = int(dut.trace_ras_top_o.value)
        sample.ras_count = int(dut.trace_ras_count_o.value)
        sample.memory = self.memory.sample()
        return sample

    def drive(self, drive):
        dut = self.dut
        dut.req_ready_i.value = int(drive.req_ready)
        redirect = drive.redirect
        dut.redirect_valid_i.value = int(redirect is not None)
        if redirect is not None and redirect != self.last_redirect:
            dut.redirect_idx_i.value = redirect.idx
            dut.redirect_offset_i.value = redirect.offset
            dut.redirect_kind_i.value = int(redirect.kind)
            dut.redirect_taken_i.value = int(redirect.taken)
            dut.redirect_rvc_i.value = int(redirect.rvc)
            dut.redirect_replay_i.value = int(redirect.replay)
            dut.redirect_empty_i.value = int(redirect.empty)
            dut.redirect_target_i.value = redirect.target
            self.last_redirect = redirect
        commit = drive.commit
        dut.commit_valid_i.value = int(commit is not None)
        if commit is not None and commit != self.last_commit:
            cfi = commit.taken_cfi or NO_TAKEN_CFI
            dut.commit_idx_i.value = commit.idx
            dut.commit_cond_mask_i.value = commit.cond_mask
            dut.commit_cfi_valid_i.value = int(cfi.valid)
            dut.commit_cfi_offset_i.value = cfi.offset
            dut.commit_cfi_kind_i.value = int(cfi.kind)
            dut.commit_cfi_rvc_i.value = int(cfi.rvc)
            dut.commit_cfi_target_i.value = cfi.target
            self.last_commit = commit
        apb = drive.apb or APB_IDLE
        if apb != self.last_apb:
            for name, value in apb.items():
                getattr(dut, name).value = value
            self.last_apb = apb
        self.memory.drive(drive.memory)

    def idle(self):
        dut = self.dut
        for name in (
            "req_ready_i",
            "redirect_valid_i",
            "redirect_idx_i",
            "redirect_offset_i",
            "redirect_kind_i",
            "redirect_taken_i",
            "redirect_rvc_i",
            "redirect_replay_i",
            "redirect_empty_i",
            "redirect_target_i",
            "commit_valid_i",
            "commit_idx_i",
            "commit_cond_mask_i",
            "commit_cfi_valid_i",
            "commit_cfi_offset_i",
            "commit_cfi_kind_i",
            "commit_cfi_rvc_i",
            "commit_cfi_target_i",
            "apb_psel_i",
            "apb_penable_i",
            "apb_pwrite_i",
            "apb_paddr_i",
            "apb_pwdata_i",
        ):
            getattr(dut, name).value = 0
        self.last_redirect = None
        self.last_commit = None
        self.last_apb = APB_IDLE
        self.memory.idle()
