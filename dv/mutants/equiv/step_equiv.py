# one induction step over both copies in one miter (dv/mutants/README.rst)
# A changed reset value needs this rather than eqy, which has no notion of reset
# and would see the register itself differ after every reset.

from pyosys import libyosys as ys


def id_(name):
    return ys.IdString(name)


def read_side(design, side, top, sources, boxes):
    boxed = " ".join(f"--blackboxed-module {b}" for b in boxes)
    ys.run_pass(f"read_slang -D SYNTHESIS --ignore-assertions --unroll-limit 1000000 {boxed} "
                f"{sources.format(side=side)} --top {top}", design)
    ys.run_pass(f"hierarchy -top {top}", design)
    ys.run_pass("proc", design)
    ys.run_pass("flatten", design)
    ys.run_pass(f"hierarchy -top {top}", design)
    ys.run_pass("memory -nordff", design)
    ys.run_pass("opt -keepdc -nodffe -nosdff", design)
    ys.run_pass(f"rename {top} {side}", design)
    ys.run_pass(f"design -stash {side}_d", design)


def prove(top, sources, register=None, guard=(), boxes=()):
    with open("status", "w") as out:
        out.write("FAIL\n")
    design = ys.Design()
    for side in ("gold", "gate"):
        read_side(design, side, top, sources, boxes)
    ys.run_pass("design -copy-from gold_d -as gold gold", design)
    ys.run_pass("design -copy-from gate_d -as gate gate", design)
    ys.run_pass("miter -equiv -flatten -make_assert gold gate miter", design)
    ys.run_pass("hierarchy -top miter", design)
    ys.run_pass("opt_clean", design)
    miter = design.module(id_("\\miter"))
    one = ys.SigSpec(ys.Const(1, 1))
    count = [0]

    def fresh(label):
        count[0] += 1
        return id_(f"$step_equiv_{label}_{count[0]}")

    # register bits of each side by name and offset
    bits = {"gold": {}, "gate": {}}
    ffs = [c for c in miter.cells_.values() if c.is_builtin_ff()]
    for cell in ffs:
        if cell.type.str() != "$dff":
            raise RuntimeError(f"register {cell.name.str()} is a {cell.type.str()}, not a plain $dff")
        q = cell.getPort(id_("\\Q")).to_sigbit_vector()
        d = cell.getPort(id_("\\D"))
        for index, bit in enumerate(q):
            name = bit.wire.name.str() if bit.wire is not None else ""
            side = next((s for s in bits if name.startswith(f"\\{s}.")), None)
            if side is None:
                raise RuntimeError(f"register bit {name} belongs to neither copy")
            key = (name[len(side) + 2:], bit.offset)
            bits[side][key] = (cell, index, ys.SigSpec(bit, 1), d.extract(index, 1))
    if sorted(bits["gold"]) != sorted(bits["gate"]):
        only = sorted(set(bits["gold"]) ^ set(bits["gate"]))
        raise RuntimeError(f"the register bits of gold and gate differ, as {only[:6]}")
    guarded = [k for k in bits["gold"] if k[0] == register]
    if register is not None and not guarded:
        raise RuntimeError(f"no register {register}")

    # guard on gold's registers, now and at the next clock
    now_terms, next_terms = ys.SigSpec(), ys.SigSpec()
    for name, value in guard:
        keys = sorted(k for k in bits["gold"] if k[0] == name)
        if not keys:
            raise RuntimeError(f"no register {name} for the guard")
        q, d = ys.SigSpec(), ys.SigSpec()
        for k in keys:
            q.append(bits["gold"][k][2])
            d.append(bits["gold"][k][3])
        constant = ys.SigSpec(ys.Const(value, len(keys)))
        now_terms.append(miter.Eq(fresh("guard_now"), q, constant))
        next_terms.append(miter.Eq(fresh("guard_next"), d, constant))
    if guard:
        guard_now = miter.ReduceAnd(fresh("guard_now"), now_terms)
        guard_next = miter.ReduceAnd(fresh("guard_next"), next_terms)

    # invariant at the next clock
    gold_d, gate_d, gold_rd, gate_rd, gold_rq, gate_rq = (ys.SigSpec() for _ in range(6))
    for k in sorted(bits["gold"]):
        g, t = bits["gold"][k], bits["gate"][k]
        if k[0] == register:
            gold_rd.append(g[3])
            gate_rd.append(t[3])
            gold_rq.append(g[2])
            gate_rq.append(t[2])
        else:
            gold_d.append(g[3])
            gate_d.append(t[3])
    miter.addAssert(fresh("assert"), miter.Eq(fresh("next_same"), gold_d, gate_d), one)
    if guarded:
        miter.addAssert(fresh("assert"),
                        miter.LogicOr(fresh("next_ok"), guard_next, miter.Eq(fresh("next_reg"), gold_rd, gate_rd)),
                        one)

        # invariant now
        miter.addAssume(fresh("assume"),
                        miter.LogicOr(fresh("now_ok"), guard_now, miter.Eq(fresh("now_reg"), gold_rq, gate_rq)),
                        one)

    # registers become free values, gate's equal ones the same values as gold's
    for cell in ffs:
        miter.remove(cell)
    for k in sorted(bits["gate"]):
        if k[0] != register:
            miter.connect(bits["gate"][k][2], bits["gold"][k][2])

    # one free value for the outputs of a black box and its twin
    # Port directions come from the i_ and o_ prefixes, since a black box has no body.
    box_cells = [c for c in miter.cells_.values() if c.type.str().lstrip("\\") in boxes]
    by_name = {c.name.str(): c for c in box_cells}
    paired = 0
    for name, cell in by_name.items():
        if not name.startswith("\\gold."):
            continue
        twin = by_name.get("\\gate." + name[len("\\gold."):])
        if twin is None:
            raise RuntimeError(f"black box {name} has no twin")
        for port, sig in list(cell.connections().items()):
            if port.str().startswith("\\o_"):
                miter.connect(twin.getPort(port), sig)
            elif port.str().startswith("\\i_"):
                miter.addAssert(fresh("assert_box"), miter.Eq(fresh("box"), sig, twin.getPort(port)), one)
            else:
                raise RuntimeError(f"port {port.str()} of {name} is neither i_ nor o_")
        miter.remove(cell)
        miter.remove(twin)
        paired += 1
    if paired * 2 != len(box_cells):
        raise RuntimeError("black boxes of gold and gate do not pair")

    ys.log(f"step_equiv: {len(bits['gold']) - len(guarded)} register bits shared, "
           f"{len(guarded)} guarded, {paired} black boxes shared\n")
    ys.run_pass("opt_clean", design)
    ys.run_pass("opt -keepdc -nodffe -nosdff -fast", design)
    ys.run_pass("setundef -anyseq", design)
    ys.run_pass("stat", design)
    ys.run_pass("sat -prove-asserts -set-assumes -verify miter", design)
    with open("status", "w") as out:
        out.write("PASS\n")
