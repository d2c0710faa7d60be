# one induction step over both copies in one miter (dv/mutants/README.rst)
# A changed reset value needs this rather than eqy, which has no notion of reset
# and would see the register itself differ after every reset.

from pyosys import libyosys as ys


def id_(name):
    return ys.IdString(name)


# a constant of any width, from its bits
def constant_of(value, width):
    return ys.SigSpec(ys.Const([bool(value >> i & 1) for i in range(width)]))


def read_side(design, side, top, sources, boxes, unknown_false=()):
    boxed = " ".join(f"--blackboxed-module {b}" for b in boxes)
    ys.run_pass(f"read_slang -D SYNTHESIS --ignore-assertions --unroll-limit 1000000 {boxed} "
                f"{sources.format(side=side)} --top {top}", design)
    ys.run_pass(f"hierarchy -top {top}", design)
    ys.run_pass("proc", design)
    ys.run_pass("flatten", design)
    ys.run_pass(f"hierarchy -top {top}", design)
    # the steps of memory -nordff without opt_mem_priority, which only drops write
    # priorities that cannot matter and takes many minutes on the gate counts'
    # arrays, whose every element has its own write port
    for step in ("opt_mem", "opt_mem_feedback", "memory_bmux2rom", "opt_clean", "memory_share",
                 "opt_mem_widen", "opt_clean", "memory_collect", "memory_map"):
        ys.run_pass(step, design)
    ys.run_pass("opt -keepdc -nodffe -nosdff", design)
    if unknown_false:
        false_unknown_terms(design.module(id_(f"\\{top}")), side, unknown_false)
    ys.run_pass(f"rename {top} {side}", design)
    ys.run_pass(f"design -stash {side}_d", design)


# The language takes an if whose condition is unknown as not taken, but read_slang
# leaves the unknown bit in the netlist, where it would become a free value. An
# unknown operand of && on one of the named lines of the gate copy is therefore
# set to 0, which gives the same branch.
def false_unknown_terms(module, side, places):
    found = 0
    for cell in module.cells_.values():
        if cell.type.str() != "$logic_and":
            continue
        src = cell.get_string_attribute(id_("\\src"))
        if not any(src.startswith(f"{side}/{place}.") for place in places):
            continue
        for port in (id_("\\A"), id_("\\B")):
            bits = cell.getPort(port).to_sigbit_vector()
            if bits and all(b.wire is None and b.data == ys.State.Sx for b in bits):
                cell.setPort(port, ys.SigSpec(ys.Const(0, len(bits))))
                found += 1
    if not found:
        raise RuntimeError(f"no unknown term of && on {', '.join(places)} in {side}")
    ys.log(f"step_equiv: {found} unknown terms of && set to 0 in {side}\n")


# A guard that holds when any one of its lists of terms holds.
class either:
    def __init__(self, *choices):
        self.choices = choices


# A freed register may differ between the copies while its guard holds on gold's
# registers. register and guard name one, free a list of (register, guard) pairs.
# A guard is a list of (register, value) terms that must all hold, or an either.
# A register, in a pair or in a guard term, may be given as (name, bit offsets) to
# take only those bits. outputs lists (output, guard) pairs of outputs that may
# differ while their guard holds, such as data whose valid bit is clear. Each
# register named in cases is proved in two cases: free, with the registers of its
# guard's single-value terms set to their values, and the same wire as gold's
# while its guard does not hold. Logic that is then equal in both copies, such as
# a multiplier or a counter's adder, is merged rather than solved twice.
def prove(top, sources, register=None, guard=(), boxes=(), unknown_false=(), free=(), outputs=(),
          cases=()):
    with open("status", "w") as out:
        out.write("FAIL\n")
    design = ys.Design()
    for side in ("gold", "gate"):
        read_side(design, side, top, sources, boxes, unknown_false if side == "gate" else ())
    ys.run_pass("design -copy-from gold_d -as gold gold", design)
    ys.run_pass("design -copy-from gate_d -as gate gate", design)
    if outputs:
        ys.run_pass("miter -equiv -flatten -make_outputs gold gate miter", design)
    else:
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

    # bits of a register, or of the given offsets of it
    def select(spec, use):
        name, offsets = (spec, None) if isinstance(spec, str) else spec
        keys = sorted(k for k in bits["gold"] if k[0] == name and (offsets is None or k[1] in offsets))
        if not keys:
            raise RuntimeError(f"no register {name}{use}")
        return keys

    frees = list(free) + ([(register, guard)] if register is not None else [])
    freed = set()
    for spec, _ in frees:
        freed.update(select(spec, ""))
    guarded = sorted(freed)

    # guard on gold's registers, now and at the next clock
    # A term whose value is a tuple holds when the register has any of its values.
    def guard_terms(terms):
        if isinstance(terms, either):
            if not terms.choices:
                raise RuntimeError("an either without a choice")
            now_any, next_any = ys.SigSpec(), ys.SigSpec()
            for choice in terms.choices:
                if not choice:
                    raise RuntimeError("an empty choice of an either")
                choice_now, choice_next = guard_terms(choice)
                now_any.append(choice_now)
                next_any.append(choice_next)
            return (miter.ReduceOr(fresh("guard_now"), now_any),
                    miter.ReduceOr(fresh("guard_next"), next_any))
        now_terms, next_terms = ys.SigSpec(), ys.SigSpec()
        for spec, value in terms:
            keys = select(spec, " for the guard")
            q, d = ys.SigSpec(), ys.SigSpec()
            for k in keys:
                q.append(bits["gold"][k][2])
                d.append(bits["gold"][k][3])
            if not isinstance(value, tuple):
                constant = constant_of(value, len(keys))
                now_terms.append(miter.Eq(fresh("guard_now"), q, constant))
                next_terms.append(miter.Eq(fresh("guard_next"), d, constant))
                continue
            now_any, next_any = ys.SigSpec(), ys.SigSpec()
            for each in value:
                constant = constant_of(each, len(keys))
                now_any.append(miter.Eq(fresh("guard_now"), q, constant))
                next_any.append(miter.Eq(fresh("guard_next"), d, constant))
            now_terms.append(miter.ReduceOr(fresh("guard_now"), now_any))
            next_terms.append(miter.ReduceOr(fresh("guard_next"), next_any))
        if not terms:
            zero = ys.SigSpec(ys.Const(0, 1))
            return zero, zero
        return (miter.ReduceAnd(fresh("guard_now"), now_terms),
                miter.ReduceAnd(fresh("guard_next"), next_terms))

    # invariant at the next clock
    gold_d, gate_d = ys.SigSpec(), ys.SigSpec()
    for k in sorted(bits["gold"]):
        if k not in freed:
            gold_d.append(bits["gold"][k][3])
            gate_d.append(bits["gate"][k][3])
    miter.addAssert(fresh("assert"), miter.Eq(fresh("next_same"), gold_d, gate_d), one)
    case_keys = []
    for spec, terms in frees:
        guard_now, guard_next = guard_terms(terms)
        if spec in cases:
            case_wire = miter.addWire(id_(f"$step_equiv_case_{len(case_keys)}"), 1)
            miter.connect(ys.SigSpec(case_wire), guard_now)
            values = [(key, value >> index & 1) for term, value in terms if not isinstance(value, tuple)
                      for index, key in enumerate(select(term, " for the guard"))]
            case_keys.append((select(spec, ""), values))
        gold_rd, gate_rd, gold_rq, gate_rq = (ys.SigSpec() for _ in range(4))
        for k in select(spec, ""):
            gold_rd.append(bits["gold"][k][3])
            gate_rd.append(bits["gate"][k][3])
            gold_rq.append(bits["gold"][k][2])
            gate_rq.append(bits["gate"][k][2])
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
        if k not in freed:
            miter.connect(bits["gate"][k][2], bits["gold"][k][2])

    # outputs equal, or free while their guard holds
    if outputs:
        guards = dict(outputs)
        ports = [w.name.str()[len("\\gold_"):] for w in miter.wires_.values()
                 if w.port_output and w.name.str().startswith("\\gold_")]
        for port in guards:
            if port not in ports:
                raise RuntimeError(f"no output {port}")
        for port in ports:
            gold_out = ys.SigSpec(miter.wire(id_(f"\\gold_{port}")))
            gate_out = ys.SigSpec(miter.wire(id_(f"\\gate_{port}")))
            same = miter.Eq(fresh("out_same"), gold_out, gate_out)
            if port in guards:
                same = miter.LogicOr(fresh("out_ok"), guard_terms(guards[port])[0], same)
            miter.addAssert(fresh("assert_out"), same, one)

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
    if len(case_keys) != len(cases):
        raise RuntimeError("a register named in cases is not freed")
    ys.run_pass("design -save step_equiv_base", design)
    for case in range(1 << len(case_keys)):
        ys.run_pass("design -load step_equiv_base", design)
        miter = design.module(id_("\\miter"))
        for index, (keys, values) in enumerate(case_keys):
            holds = case >> index & 1
            case_wire = ys.SigSpec(miter.wire(id_(f"$step_equiv_case_{index}")))
            miter.addAssume(fresh("assume_case"), miter.Eq(fresh("case"), case_wire, ys.SigSpec(ys.Const(holds, 1))),
                            one)
            if holds:
                for (name, offset), value in values:
                    miter.connect(ys.SigSpec(miter.wire(id_(f"\\gold.{name}")), offset, 1),
                                  ys.SigSpec(ys.Const(value, 1)))
            else:
                for name, offset in keys:
                    miter.connect(ys.SigSpec(miter.wire(id_(f"\\gate.{name}")), offset, 1),
                                  ys.SigSpec(miter.wire(id_(f"\\gold.{name}")), offset, 1))
        ys.log(f"step_equiv: case {case + 1} of {1 << len(case_keys)}\n")
        ys.run_pass("opt_clean", design)
        ys.run_pass("opt -keepdc -nodffe -nosdff -fast", design)
        ys.run_pass("setundef -anyseq", design)
        ys.run_pass("stat", design)
        if not case_keys:
            ys.run_pass("sat -prove-asserts -set-assumes -verify miter", design)
            continue

        # Bits that are one signal in both copies are equal, so only the others are
        # compared, which leaves merged logic out of the assertions' cones.
        for cell in list(miter.cells_.values()):
            if cell.type.str() != "$eq" or not any(tag in cell.name.str()
                                                   for tag in ("_next_same_", "_next_reg_", "_out_same_")):
                continue
            kept_a, kept_b = ys.SigSpec(), ys.SigSpec()
            for a, b in zip(cell.getPort(id_("\\A")).to_sigbit_vector(), cell.getPort(id_("\\B")).to_sigbit_vector()):
                if a != b:
                    kept_a.append(ys.SigSpec(a, 1))
                    kept_b.append(ys.SigSpec(b, 1))
            if kept_a.size() == 0:
                kept_a, kept_b = ys.SigSpec(ys.Const(0, 1)), ys.SigSpec(ys.Const(0, 1))
            cell.setPort(id_("\\A"), kept_a)
            cell.setPort(id_("\\B"), kept_b)
            cell.setParam(id_("\\A_WIDTH"), ys.Const(kept_a.size(), 32))
            cell.setParam(id_("\\B_WIDTH"), ys.Const(kept_b.size(), 32))

        # each assertion alone, with its input cone and every assumption
        checks = sorted(c.name.str().removeprefix("\\") for c in miter.cells_.values() if c.type.str() == "$assert")
        for check in checks:
            ys.run_pass(f"sat -prove-asserts -set-assumes -verify c:{check} %ci* t:$assume %ci* %u", design)
    with open("status", "w") as out:
        out.write("PASS\n")
