# Top-level bench parts that run without the simulator

import logging
import random
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for path in (HERE / "top", HERE.parent):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from model import CfiKind, make_pc, next_chunk_pc  # noqa: E402
from top_backend import FIXED, GOOD, STACK_DEPTH, WRONG, Backend, Knobs, Plan, ReturnStack  # noqa: E402
from top_bench import Bench, CheckFailure  # noqa: E402
from top_program import DynInst, Program, ProgramError, TruePath, random_program  # noqa: E402
from top_signals import Request, Sample  # noqa: E402

BASE = 0x80000000 >> 1


def parse(text):
    return Program.parse(".org 0x80000000\n" + text)


# Programs

def test_layout_and_labels():
    program = parse("main: alu\n c.alu 2\nnext: br main loop=3\n.at 15\nlast: alu\n j main\n")
    assert program.labels["main"] == BASE
    assert program.labels["next"] == BASE + 4
    inst = program.insts[BASE + 4]
    assert inst.kind == CfiKind.COND and inst.size == 4 and inst.targets == [BASE]
    assert program.insts[BASE + 15].size == 4
    assert program.insts[BASE + 17].kind == CfiKind.JUMP


def test_bad_programs_are_refused():
    with pytest.raises(ProgramError):
        parse("j nowhere\n")
    with pytest.raises(ProgramError):
        parse("alu\n.org 0x80000002\nalu\n")
    with pytest.raises(ProgramError):
        parse("br main sometimes\n")


def run_pattern(pattern, count):
    program = parse(f"main: br main {pattern}\n j main\n")
    path = TruePath(program, 1)
    outcomes = [path[i].taken for i in range(2 * count) if path[i].kind == CfiKind.COND]
    return "".join("T" if taken else "N" for taken in outcomes[:count])


def test_branch_patterns():
    assert run_pattern("loop=3", 7) == "TTNTTNT"
    assert run_pattern("exit=3", 7) == "NNTNNTN"
    assert run_pattern("period=TNN", 6) == "TNNTNN"


def test_correlated_branch():
    program = parse(
        "main:\na: br a_end period=TTNN\na_end:\nb: br b_end period=TNTN\nb_end:\n"
        "c: br c_end corr=a^b\nc_end:\n j main\n"
    )
    path = TruePath(program, 1)
    outcomes = {}
    for position in range(40):
        inst = path[position]
        if inst.kind == CfiKind.COND:
            outcomes.setdefault(inst.pc, []).append(inst.taken)
    a, b, c = (outcomes[pc] for pc in sorted(outcomes))
    assert c == [x ^ y for x, y in zip(a, b)]


def test_calls_returns_and_pop_push():
    program = parse(
        "main: call co\n alu\n poppush\n c.alu\n j main\n"
        ".org 0x80000100\nco: c.alu\n c.poppush\n alu\n ret\n"
    )
    path = TruePath(program, 1)
    pcs = [path[i].pc for i in range(9)]
    co = BASE + 0x80
    assert pcs == [BASE, co, co + 1, BASE + 2, BASE + 4, co + 2, co + 4, BASE + 6, BASE + 7]


@pytest.mark.parametrize(
    "line, kind",
    [
        ("jal ra main", CfiKind.CALL),
        ("jal t0 main", CfiKind.CALL),
        ("jal x0 main", CfiKind.JUMP),
        ("jal a0 main", CfiKind.JUMP),
        ("jalr zero a5 main", CfiKind.IJUMP),
        ("jalr ra a5 main", CfiKind.ICALL),
        ("jalr x5 t1 main", CfiKind.ICALL),
        ("jalr ra x1 main", CfiKind.ICALL),
        ("jalr zero ra", CfiKind.RET),
        ("jalr x0 t0", CfiKind.RET),
        ("jalr ra t0", CfiKind.POP_PUSH),
        ("jalr t0 x1", CfiKind.POP_PUSH),
        ("callr main", CfiKind.ICALL),
        ("c.callr main", CfiKind.ICALL),
        ("c.jalr main", CfiKind.ICALL),
        ("call main", CfiKind.CALL),
        ("c.jal main", CfiKind.CALL),
        ("jr main", CfiKind.IJUMP),
    ],
)
def test_jump_kinds_follow_the_link_hints(line, kind):
    program = parse(f"main: {line}\n j main\n")
    assert program.insts[BASE].kind == kind


def test_bad_jump_operands_are_refused():
    for line in ("jal q7 main", "jalr ra main", "jalr zero ra main", "jalr ra a5"):
        with pytest.raises(ProgramError):
            parse(f"main: {line}\n j main\n")


def test_indirect_calls_push_the_return_address():
    program = parse("main: jalr ra a5 f,g cycle\n c.jalr g\n j main\n.org 0x80000100\nf: ret\ng: c.ret\n")
    path = TruePath(program, 1)
    pcs = [path[i].pc for i in range(6)]
    f = BASE + 0x80
    assert pcs == [BASE, f, BASE + 2, f + 2, BASE + 3, BASE]
    assert [path[i].kind for i in (0, 2)] == [CfiKind.ICALL, CfiKind.ICALL]


def test_repeat_first_and_next():
    program = parse("main:\n.rept 2\n c.br .next first\n c.alu\n.endr\n j main\n")
    assert [program.insts[BASE + step].kind for step in range(5)] == [
        CfiKind.COND,
        CfiKind.NONE,
        CfiKind.COND,
        CfiKind.NONE,
        CfiKind.JUMP,
    ]
    assert program.insts[BASE].targets == [BASE + 1]
    path = TruePath(program, 1)
    outcomes = [path[i].taken for i in range(15) if path[i].kind == CfiKind.COND]
    assert outcomes == [True, True, False, False, False, False]
    with pytest.raises(ProgramError):
        parse(".rept 2\n alu\n")


@pytest.mark.parametrize("name", sorted(path.stem for path in (HERE / "cases").glob("*.s")))
def test_directed_programs_run(name):
    path = TruePath(Program.load(name), 1)
    for position in range(5000):
        path[position]


@pytest.mark.parametrize("seed", range(5))
def test_random_programs_run(seed):
    path = TruePath(random_program(seed), seed)
    for position in range(20000):
        path[position]


# Walking fetch blocks against the true path

def backend_for(text):
    program = parse(text)
    path = TruePath(program, 1)
    knobs = Knobs(replay_rate=0.0, confirm_rate=0.0)
    return Backend(random.Random(1), knobs, path), path


def request(start, end, taken, next_pc, kind=CfiKind.NONE, rvc=False):
    return Request(0, start, end, taken, next_pc, kind, rvc)


def walk(backend, seq, req):
    backend.receive(seq, seq, req)
    backend.examine(seq)
    return backend.entries[-1]


STRAIGHT = "main: alu\n c.alu\n br far period=TN\n alu\n j main\n.org 0x80000100\nfar: j main\n"


def test_correct_block_is_good():
    backend, _ = backend_for(STRAIGHT)
    entry = walk(backend, 0, request(BASE, 3, True, BASE + 0x80, CfiKind.COND))
    assert entry.state == GOOD
    assert (entry.start_position, entry.end_position) == (0, 3)
    commit = backend.commit_payload(entry)
    assert commit.cond_mask == 1 << 3
    assert commit.taken_cfi.valid and commit.taken_cfi.offset == 3 and commit.taken_cfi.target == BASE + 0x80


def test_missed_taken_branch_redirects():
    backend, _ = backend_for(STRAIGHT)
    entry = walk(backend, 0, request(BASE, 15, False, next_chunk_pc(BASE)))
    assert entry.state == WRONG
    plan = entry.plans[0]
    assert (plan.redirect.offset, plan.redirect.kind, plan.redirect.taken) == (3, CfiKind.COND, True)
    assert plan.redirect.target == BASE + 0x80
    assert plan.due >= entry.first_cycle + 4


def test_predicted_taken_non_branch_redirects_as_none():
    backend, _ = backend_for(STRAIGHT)
    entry = walk(backend, 0, request(BASE, 2, True, BASE + 0x40))
    plan = entry.plans[0]
    assert plan.reason == "not_taken"
    assert (plan.redirect.offset, plan.redirect.kind, plan.redirect.replay) == (2, CfiKind.NONE, False)
    assert plan.redirect.target == BASE + 3 and plan.redirect.rvc


def test_not_taken_to_fall_through_redirects():
    backend, _ = backend_for("main: c.alu\n br skip period=N\nskip: alu\n j main\n")
    entry = walk(backend, 0, request(BASE, 1, True, BASE + 3, CfiKind.COND))
    assert entry.state == WRONG
    plan = entry.plans[0]
    assert plan.reason == "not_taken"
    redirect = plan.redirect
    assert (redirect.offset, redirect.kind, redirect.taken, redirect.rvc) == (1, CfiKind.COND, False, False)
    assert redirect.target == BASE + 3 and not redirect.replay


def test_end_inside_an_instruction_redirects():
    backend, _ = backend_for(STRAIGHT)
    entry = walk(backend, 0, request(BASE, 1, True, BASE + 0x40))
    plan = entry.plans[0]
    assert plan.reason == "split_end"
    assert (plan.redirect.offset, plan.redirect.kind, plan.redirect.target) == (0, CfiKind.NONE, BASE + 2)


def test_wrong_target_redirects():
    backend, _ = backend_for(STRAIGHT)
    entry = walk(backend, 0, request(BASE, 3, True, BASE + 0x90))
    assert entry.plans[0].reason == "target"


def test_straddling_instruction_and_next_block():
    backend, _ = backend_for("main: .at 15\n alu\n c.alu\n j main\n")
    first = walk(backend, 0, request(BASE, 15, False, next_chunk_pc(BASE)))
    assert first.state == GOOD
    second = walk(backend, 1, request(next_chunk_pc(BASE), 2, True, BASE, CfiKind.JUMP))
    assert second.state == GOOD and second.straddle_start


def test_replay_rules():
    backend, path = backend_for(STRAIGHT)
    entry = walk(backend, 0, request(BASE, 3, True, BASE + 0x80, CfiKind.COND))
    backend._plan_replay(entry, 0, 10)
    backend._plan_replay(entry, 2, 10, allow_empty=False)
    void, partial = entry.plans
    assert void.voids and void.redirect.empty and void.redirect.target == path[0].pc
    assert not partial.voids and partial.redirect.offset == 3 and partial.end_position == 2

    backend.redirect_taken(10, entry, partial)
    assert entry.state == FIXED and entry.end_position == 2
    commit = backend.commit_payload(entry)
    assert commit.cond_mask == 0 and not commit.taken_cfi.valid


def test_start_must_match_true_path():
    backend, _ = backend_for(STRAIGHT)
    with pytest.raises(AssertionError):
        walk(backend, 0, request(make_pc(BASE >> 4, 2), 3, True, BASE + 0x80))


# Kind and length of the taken instruction

CALLS = "main: c.alu\n call far\n c.jal far\n j main\n.org 0x80000100\nfar: ret\n"


@pytest.mark.parametrize(
    "kind, rvc, good",
    [
        (CfiKind.CALL, False, True),
        (CfiKind.JUMP, False, False),
        (CfiKind.ICALL, False, False),
        (CfiKind.CALL, True, False),
    ],
)
def test_taken_instruction_must_match_kind_and_length(kind, rvc, good):
    backend, _ = backend_for(CALLS)
    entry = walk(backend, 0, request(BASE, 1, True, BASE + 0x80, kind, rvc))
    if good:
        assert entry.state == GOOD and not entry.plans
        return
    assert entry.state == WRONG
    plan = entry.plans[0]
    assert plan.reason == "kind_mismatch"
    redirect = plan.redirect
    assert (redirect.offset, redirect.kind, redirect.taken, redirect.rvc) == (1, CfiKind.CALL, True, False)
    assert redirect.target == BASE + 0x80 and not redirect.replay
    assert plan.end_position == 2


def test_short_call_predicted_long_redirects():
    backend, _ = backend_for(CALLS)
    walk(backend, 0, request(BASE, 1, True, BASE + 0x80, CfiKind.CALL))
    walk(backend, 1, request(BASE + 0x80, 0, True, BASE + 3, CfiKind.RET))
    entry = walk(backend, 2, request(BASE + 3, 3, True, BASE + 0x80, CfiKind.CALL, False))
    plan = entry.plans[0]
    assert plan.reason == "kind_mismatch" and plan.redirect.rvc and plan.redirect.kind == CfiKind.CALL


def test_conditional_taken_for_a_jump_redirects():
    backend, _ = backend_for(STRAIGHT)
    entry = walk(backend, 0, request(BASE, 3, True, BASE + 0x80, CfiKind.JUMP))
    plan = entry.plans[0]
    assert plan.reason == "kind_mismatch"
    assert (plan.redirect.kind, plan.redirect.taken, plan.redirect.target) == (CfiKind.COND, True, BASE + 0x80)


# Return stack of the true path

def inst(kind, pc=BASE, size=4):
    return DynInst(pc, size, kind, True, 0, 0)


def test_return_stack_drops_the_oldest():
    stack = ReturnStack()
    for step in range(STACK_DEPTH + 1):
        stack.apply(inst(CfiKind.CALL, BASE + 2 * step))
    assert stack.count == STACK_DEPTH
    assert stack.top == BASE + 2 * STACK_DEPTH + 2
    assert stack.addresses[0] == BASE + 4
    for _ in range(STACK_DEPTH):
        stack.apply(inst(CfiKind.RET))
    assert (stack.count, stack.top) == (0, None)
    stack.apply(inst(CfiKind.RET))
    assert stack.count == 0


def test_return_stack_operations():
    stack = ReturnStack()
    stack.apply(inst(CfiKind.POP_PUSH, BASE, 2))
    assert (stack.count, stack.top) == (1, BASE + 1)
    stack.apply(inst(CfiKind.ICALL, BASE + 8))
    stack.apply(inst(CfiKind.POP_PUSH, BASE + 20))
    assert stack.addresses == [BASE + 1, BASE + 22]
    for kind in (CfiKind.COND, CfiKind.JUMP, CfiKind.IJUMP, CfiKind.NONE):
        stack.apply(inst(kind))
    assert stack.addresses == [BASE + 1, BASE + 22]


NESTED = "main: call f\n c.alu\n call g\n j main\n.org 0x80000100\nf: c.alu\n ret\ng: ret\n"
F = BASE + 0x80


def nested_backend(ras=(True, True, True)):
    backend, path = backend_for(NESTED)
    requests = [
        request(BASE, 0, True, F, CfiKind.CALL),
        request(F, 1, True, BASE + 2, CfiKind.RET),
        request(BASE + 2, 3, True, F + 3, CfiKind.CALL),
    ]
    for seq, req in enumerate(requests):
        backend.receive(seq, seq, req, ras[seq])
        backend.examine(seq)
    assert [entry.state for entry in backend.entries] == [GOOD] * 3
    return backend, path


def confirm(backend, entry):
    backend._plan_confirm(entry, 10)
    return entry.plans[-1]


def test_stack_after_a_redirect_follows_the_true_path():
    backend, _ = nested_backend()
    first, second, third = backend.entries
    assert backend.stack_after(first, confirm(backend, first)).addresses == [BASE + 2]
    assert backend.stack_after(second, confirm(backend, second)).count == 0
    assert backend.stack_after(third, confirm(backend, third)).addresses == [BASE + 5]

    # A replayed call pushes nothing, and a voided entry applies nothing
    backend._plan_replay(third, 4, 10, allow_empty=False)
    assert backend.stack_after(third, third.plans[-1]).count == 0
    backend._plan_replay(third, 3, 10, allow_empty=False)
    assert third.plans[-1].voids and backend.stack_after(third, third.plans[-1]).count == 0

    # Commits move the start of the walk, not its result
    backend.commit_taken(20, first)
    assert backend.committed_stack.addresses == [BASE + 2]
    assert backend.stack_after(third, confirm(backend, third)).addresses == [BASE + 5]
    backend.commit_taken(21, second)
    assert backend.committed_stack.count == 0
    assert backend.stack_after(third, confirm(backend, third)).addresses == [BASE + 5]


def test_stack_after_skips_entries_with_the_stack_off():
    backend, _ = nested_backend(ras=(True, False, True))
    third = backend.entries[2]
    assert backend.stack_after(third, confirm(backend, third)).addresses == [BASE + 2, BASE + 5]
    backend.commit_taken(20, backend.entries[0])
    backend.commit_taken(21, backend.entries[0])
    assert backend.committed_stack.addresses == [BASE + 2]
    backend.restart()
    assert backend.committed_stack.count == 0


# Checks of the bench that run on a sample alone

def quiet_bench(text, monkeypatch, label=None):
    if label is None:
        monkeypatch.delenv("TOP_EXACT_RETURNS", raising=False)
    else:
        monkeypatch.setenv("TOP_EXACT_RETURNS", label)
    return Bench(parse(text), 1, Knobs(), logging.getLogger("bench"))


def test_path_stack_check_compares_count_and_top(monkeypatch):
    bench = quiet_bench(NESTED, monkeypatch)
    stack = ReturnStack([BASE + 2, BASE + 5])
    bench.path_stack_due = (7, 3, stack)
    bench._check_path_stack(6, Sample(ras_count=0))
    bench._check_path_stack(7, Sample(ras_count=2, ras_top=BASE + 5))
    assert bench.cover["ras_path_checked"] == 1 and bench.path_stack_due is None
    for seen in (Sample(ras_count=3, ras_top=BASE + 5), Sample(ras_count=2, ras_top=BASE + 2)):
        bench.path_stack_due = (7, 3, stack)
        with pytest.raises(CheckFailure):
            bench._check_path_stack(7, seen)
    bench.path_stack_due = (7, 3, ReturnStack())
    bench._check_path_stack(7, Sample(ras_count=0, ras_top=BASE))
    bench.path_stack_due = (7, 3, stack)
    with pytest.raises(CheckFailure):
        bench._check_path_stack(8, Sample(ras_count=2, ras_top=BASE + 5))


def test_return_target_check_arms_after_the_label(monkeypatch):
    bench = quiet_bench(NESTED, monkeypatch, label="g")
    backend = bench.backend
    requests = [
        request(BASE, 0, True, F, CfiKind.CALL),
        request(F, 1, True, BASE + 2, CfiKind.RET),
        request(BASE + 2, 3, True, F + 3, CfiKind.CALL),
        request(F + 3, 3, True, BASE + 9, CfiKind.RET),
    ]
    for seq, req in enumerate(requests):
        backend.receive(seq, seq, req)
        backend.examine(seq)
    first, second, third, fourth = backend.entries
    wrong = fourth.plans[0]
    assert fourth.state == WRONG and wrong.reason == "target"
    bench._check_return_target(1, fourth, wrong)

    # The first commit of g's block arms the check
    for entry in (first, second, third):
        bench._note_exact_returns(entry)
    assert not bench.exact_returns and not bench.cover["exact_return_checked"]
    backend.redirect_taken(1, fourth, wrong)
    bench._note_exact_returns(fourth)
    assert bench.exact_returns
    with pytest.raises(CheckFailure):
        bench._check_return_target(2, fourth, wrong)
    bench._check_return_target(2, fourth, Plan(2, 5, wrong.redirect, "taken"))
    bench._note_exact_returns(second)
    assert bench.cover["exact_return_checked"] == 1
