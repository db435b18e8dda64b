import functools
import itertools
from dataclasses import replace

import galois
import numpy as np
import pytest
import reedsolo

from crs_model import (Build, LATENCY, Profile, RegModel, RsCode, RxModel, RxOut, TxModel,
                       pack_rx_tdata, pack_rx_tuser, pack_tx_tuser, unpack_rx_tdata,
                       unpack_rx_tuser, unpack_tx_tuser)
from crs_model import channel, pcs
from crs_model import regs as regmap
from crs_model.header import RECEIVED, decode
from crs_model.header_bench import TARGET, header_words
from crs_model.header_codes import header_code
from crs_model.rx_header import CTRL, bank_writes, pack_header

BUILDS = {"large": Build.large(), "small": Build.small()}


@functools.lru_cache(maxsize=None)
def reference_field(m, poly):
    # pure-python arithmetic, as compiling the JIT kernels costs far more than these checks. galois
    # shares the class with Build.field, which then runs in this mode too.
    return galois.GF(2 ** m, irreducible_poly=poly, primitive_element=2, compile="python-calculate")


@functools.lru_cache(maxsize=None)
def _full_code(m, poly, fcr, t):
    period = 2 ** m - 1
    return galois.ReedSolomon(period, period - 2 * t, c=fcr, field=reference_field(m, poly))


for _build in BUILDS.values():
    reference_field(_build.m, _build.poly)


def other_poly(m):
    return int(list(itertools.islice(galois.primitive_polys(2, m), 3))[2])


@pytest.fixture(scope="module", params=["large", "small", "large_alt", "small_alt"])
def build(request):
    if request.param in BUILDS:
        selected = BUILDS[request.param]
    else:
        base = BUILDS[request.param.split("_")[0]]
        selected = Build(base.m, base.w, base.n_max, base.eta_max, other_poly(base.m), 3)
    reference_field(selected.m, selected.poly)
    return selected


def profiles(build):
    top = build.n_max
    low = 11 * build.w
    chosen = [Profile(top, top - 2, 1), Profile(low, low - 32, 16)]
    if build.poly == int(galois.primitive_poly(2, build.m)):
        chosen.append(build.reset_profile)
    return chosen


def full_code(build, t):
    """Full-length code, shortened by galois when given k-symbol messages."""
    return _full_code(build.m, build.poly, build.fcr, t)


def random_message(build, profile, rng):
    return rng.integers(0, build.order, profile.k).tolist()


def flat(values):
    return [int(v) for v in values]


# field and code definition
def test_builds():
    large, small = BUILDS["large"], BUILDS["small"]
    assert large.poly == int(galois.primitive_poly(2, 10)) == 0x409
    assert small.poly == int(galois.primitive_poly(2, 8)) == 0x11D
    assert (large.m, large.w, large.n_max, large.eta_max, large.fcr) == (10, 48, 1023, 5, 1)
    assert (small.m, small.w, small.n_max, small.eta_max, small.fcr) == (8, 16, 255, 4, 1)
    assert large.reset_profile == Profile(544, 514, 15)
    assert small.reset_profile == Profile(255, 223, 16)
    for build in (large, small):
        assert int(build.field.irreducible_poly) == build.poly
        assert int(build.field.primitive_element) == 2
        alpha = reference_field(build.m, build.poly).primitive_element
        assert all(int(alpha ** e) == build.power(e) for e in range(0, build.period, 7))


def test_encode_galois(build):
    rng = np.random.default_rng(11)
    for profile in profiles(build):
        code = RsCode(build, profile)
        reference = full_code(build, profile.t)
        for _ in range(2):
            message = random_message(build, profile, rng)
            expected = flat(reference.encode(reference.field(message)))
            assert code.encode(message) == expected
            assert code.is_codeword(expected)


def test_encode_reedsolo(build):
    rng = np.random.default_rng(12)
    for profile in profiles(build):
        code = RsCode(build, profile)
        codec = reedsolo.RSCodec(nsym=2 * profile.t, nsize=build.period, fcr=build.fcr,
                                 prim=build.poly, generator=2, c_exp=build.m)
        for _ in range(3):
            message = random_message(build, profile, rng)
            assert code.encode(message) == flat(codec.encode(message))


def test_decode_galois(build):
    rng = np.random.default_rng(13)
    for profile in profiles(build):
        code = RsCode(build, profile)
        reference = full_code(build, profile.t)
        counts = [1, profile.t, profile.t + 1]
        if build.m == 8:
            counts += [0, profile.t // 2, profile.t + 1, profile.t + 2]
        for errors in counts:
            word = code.encode(random_message(build, profile, rng))
            received, positions = channel.add_symbol_errors(word, errors, rng, build.field,
                                                            return_positions=True)
            result = code.decode(received)
            expected, found = reference.decode(reference.field(received), output="codeword", errors=True)
            if errors <= profile.t:
                assert result.ok and result.word == word and result.changed == errors
                assert result.positions == positions
                assert found == errors and flat(expected) == word
            elif found >= 0 and code.is_codeword(flat(expected)):
                assert result.ok and result.word == flat(expected)
            else:
                assert not result.ok and result.word == received and result.changed == 0


def test_decode_beyond_t(build):
    """t + 1 errors: a success must be a codeword of the profile within t of the received word."""
    rng = np.random.default_rng(14)
    profile = Profile(11 * build.w, 11 * build.w - 2, 1)
    code = RsCode(build, profile)
    for _ in range(200):
        received = channel.add_symbol_errors(code.encode(random_message(build, profile, rng)), 2,
                                             rng, build.field)
        result = code.decode(received)
        if result.ok:
            assert code.is_codeword(result.word)
            assert sum(a != b for a, b in zip(result.word, received)) == result.changed <= 1
        else:
            assert result.word == received


def min_weight_word(build, t, support):
    """Full-length codeword whose nonzero symbols sit exactly at the given exponents."""
    field = reference_field(build.m, build.poly)
    alpha = field.primitive_element
    free, fixed = support[:-1], support[-1]
    matrix = field([[int(alpha ** ((build.fcr + i) * s)) for s in free] for i in range(2 * t)])
    column = field([int(alpha ** ((build.fcr + i) * fixed)) for i in range(2 * t)])
    values = np.linalg.solve(matrix, column)
    return dict(zip(support, flat(values) + [1]))


def test_decode_miscorrection_past_n(build):
    rng = np.random.default_rng(15)
    for profile in profiles(build):
        if profile.n == build.period:
            continue
        t, n = profile.t, profile.n
        code = RsCode(build, profile)
        word = code.encode(random_message(build, profile, rng))

        # minimum-weight word with one symbol at an exponent at or beyond n
        inside = sorted(rng.choice(n, 2 * t, replace=False).tolist())
        beyond = int(rng.integers(n, build.period))
        weights = min_weight_word(build, t, inside + [beyond])

        # t + 1 of its symbols inside the shortened code, so the rest lie within t
        received = list(word)
        for exponent in inside[:t + 1]:
            received[n - 1 - exponent] ^= weights[exponent]

        padded = [0] * (build.period - n) + received
        reference = full_code(build, t)
        decoded, found = reference.decode(reference.field(padded), output="codeword", errors=True)
        assert found == t and flat(decoded)[build.period - 1 - beyond] == weights[beyond]

        result = code.decode(received)
        assert not result.ok and result.word == received and result.changed == 0


# bus packing
def test_tuser_layout():
    fields = dict(nodata=1, sop=1, rej=0, sop_idx=47, sop_kind=1, sop_tag=0xA5, abort=1,
                  abort_kind=0, abort_tag=0x3C, eop=1, eop_idx=33, eop_kind=1, eop_tag=0xFF,
                  corr_cnt=0x1FF, uncorr=1, rescued=0, timeout=1, lowconf=0, overrun=1)
    word = pack_rx_tuser(fields)
    unpacked = unpack_rx_tuser(word)
    assert {name: unpacked[name] for name in fields} == fields
    assert not any(value for name, value in unpacked.items() if name not in fields)
    assert word >> 44 & 0x1FF == 0x1FF and word >> 36 & 0xFF == 0xFF and word >> 57 == 1
    assert pack_rx_tuser(dict(sop_idx=1)) == 1 << 3
    assert pack_rx_tuser(dict(abort_tag=1)) == 1 << 20
    start = dict(sop=1, sop_idx=5, tag=0x81)
    assert pack_tx_tuser(start) == 1 | 5 << 1 | 0x81 << 7
    assert unpack_tx_tuser(pack_tx_tuser(start)) == start
    hard = list(range(16))
    levels = [(3 * i) % 8 for i in range(16 * 8)]
    word = pack_rx_tdata(hard, levels, 8)
    assert word >> (16 * 8 + 3 * (2 * 8 + 5)) & 7 == levels[2 * 8 + 5]
    assert unpack_rx_tdata(word, 8, 16) == (hard, levels)


# channel and schedules
def test_channel():
    rng = np.random.default_rng(16)
    build = BUILDS["large"]
    bits = rng.integers(0, 2, 20000)
    hard, levels = channel.awgn_levels(bits, 4.0, rng)
    assert np.all(hard == (levels >= 4)) and levels.min() >= 0 and levels.max() <= 7
    assert 0 < np.mean(hard != bits) < 0.05
    hard, levels = channel.awgn_levels(bits, rng=rng, sigma=1e-3)
    assert np.all(hard == bits) and set(np.unique(levels)) == {1, 6}

    symbols = rng.integers(0, build.order, 48).tolist()
    for confidence in range(4):
        levels = channel.levels_for(symbols, build.m, confidence, rng)
        assert np.all(channel.bit_confidence(levels) == confidence)
        assert channel.bits_to_symbols(np.array(levels) >= 4, build.m).tolist() == symbols
    wanted = rng.integers(0, 4, 48)
    levels = channel.levels_for(symbols, build.m, wanted, rng)
    assert np.all(channel.symbol_confidence(levels, build.m) == wanted)
    assert channel.bits_to_symbols(np.array(levels) >= 4, build.m).tolist() == symbols

    for count in (0, 1, 16, 17):
        corrupted = channel.add_symbol_errors(symbols, count, rng, build.field)
        assert sum(a != b for a, b in zip(corrupted, symbols)) == count
    corrupted = channel.add_symbol_errors(symbols, [0, 47], rng, build.field)
    assert [i for i, (a, b) in enumerate(zip(corrupted, symbols)) if a != b] == [0, 47]


def test_pcs_schedule():
    build = BUILDS["small"]
    rng = np.random.default_rng(17)
    stream = pcs.PcsStream(build, rng)
    first = stream.add(list(range(20)))
    second = stream.add(list(range(30)), idle_after_beats={0: 2})
    third = stream.add(list(range(5)), start_idx=3)
    fourth = stream.add(list(range(5)), start_idx=3, kind=1)
    stream.strobe(40)
    schedule = stream.cycles()

    def span(item):
        return item["first_beat"], item["start_idx"], item["last_beat"], item["last_idx"]

    assert span(first) == (0, 0, 1, 3)
    assert span(second) == (1, 4, 3, 1)
    assert (third["first_beat"], third["start_idx"]) == (3, 3)
    assert (fourth["first_beat"], fourth["start_idx"]) == (4, 3)
    assert [item is None for item in schedule] == [False, False, True, True, False, False, False, False]
    assert schedule[1]["sop"] and schedule[1]["sop_idx"] == 4
    assert schedule[5]["owner"] == [1, 1, None] + [2] * 5 + [None] * 8
    assert schedule[6]["kind"] == 1 and schedule[7]["sop_idx"] == 40
    assert all(len(item["hard"]) == 16 and len(item["levels"]) == 128 for item in schedule if item)


# receive model
def stream_of(build, rng, entries):
    """entries: (symbols, kwargs) for PcsStream.add. Returns the schedule."""
    stream = pcs.PcsStream(build, rng)
    items = [stream.add(symbols, **kwargs) for symbols, kwargs in entries]
    return stream, items


def edge_map(schedule, first_edge):
    """Input edge of every beat in a schedule."""
    edges = []
    for offset, item in enumerate(schedule):
        if item is not None:
            edges.append(first_edge + offset)
    return edges


def marks(outputs):
    return {out.edge: {k: v for k, v in out.tuser.items() if v} for out in outputs
            if any(out.tuser.values())}


@pytest.mark.parametrize("name", ["large", "small"])
def test_rx_back_to_back(name):
    build = BUILDS[name]
    rng = np.random.default_rng(21)
    profile = Profile(255, 223, 16, tag=9) if name == "small" else Profile(1021, 991, 15, tag=9)
    code = RsCode(build, profile)
    words, entries, errors = [], [], []
    for index in range(12):
        word = code.encode(random_message(build, profile, rng))
        count = [0, 3, profile.t, profile.t + 2][index % 4]
        words.append(word)
        errors.append(count)
        entries.append((channel.add_symbol_errors(word, count, rng, build.field), {}))
    stream, items = stream_of(build, rng, entries)
    schedule = stream.cycles()
    rx = RxModel(build, profile)
    pcs.feed(rx, schedule, first_edge=50)
    outputs = rx.outputs()

    # one output per beat, 1024 edges later, no idle in a full-rate stream
    assert [out.edge for out in outputs] == [50 + LATENCY + i for i in range(len(schedule))]
    assert not any(out.nodata for out in outputs)

    # marks at the codeword boundaries
    w = build.w
    expected = {}
    for index, count in enumerate(errors):
        start = index * profile.n
        end = start + profile.n - 1
        head = expected.setdefault(50 + LATENCY + start // w, {})
        head.update(sop=1, sop_idx=start % w, sop_tag=9)
        tail = expected.setdefault(50 + LATENCY + end // w, {})
        tail.update(eop=1, eop_idx=end % w, eop_tag=9)
        if count <= profile.t:
            if count:
                tail["corr_cnt"] = count
        else:
            tail["uncorr"] = 1
    for entry in expected.values():
        entry.setdefault("sop_idx", 0)
    assert marks(outputs) == {edge: {k: v for k, v in entry.items() if v} for edge, entry in expected.items()}

    # data corrected in place, failures as received, filler untouched
    released = sum(([out.data] for out in outputs), [])
    symbols = [s for beat in released for s in beat]
    received = [s for item in schedule for s in item["hard"]]
    for index, word in enumerate(words):
        span = slice(index * profile.n, (index + 1) * profile.n)
        assert symbols[span] == (word if errors[index] <= profile.t else received[span])
    tail = len(words) * profile.n
    assert symbols[tail:] == received[tail:]


def test_rx_idle_cycles_and_gap_abort():
    build = BUILDS["small"]
    rng = np.random.default_rng(22)
    profile = Profile(255, 223, 16, tag=3)
    code = RsCode(build, profile)
    words = [code.encode(random_message(build, profile, rng)) for _ in range(4)]
    received = [channel.add_symbol_errors(word, 2, rng, build.field) for word in words]
    stream, items = stream_of(build, rng, [
        (received[0], dict(idle_after_beats={2: 4, 5: 4})),
        (received[1], dict(idle_after_beats={2: 4, 5: 5})),
        (received[2], dict(idle_after_beats={3: 9})),
        (received[3], dict(start_idx=0)),
    ])
    schedule = stream.cycles()
    rx = RxModel(build, profile)
    pcs.feed(rx, schedule, first_edge=0, finish_idles=4)
    outputs = rx.outputs()
    cws = rx.codewords()

    # eight idle cycles in total are allowed
    assert cws[0]["state"] == "decoded" and cws[0]["released"] == words[0] and cws[0]["gaps"] == 8

    # the ninth aborts in its own cycle with a nodata beat
    idle_edges = [edge for edge, item in enumerate(schedule) if item is None]
    second_idles = idle_edges[8:17]
    nodata = [out for out in outputs if out.nodata]
    assert [out.edge for out in nodata] == [second_idles[8] + LATENCY, idle_edges[-1] + LATENCY]
    assert nodata[0].data == [0] * build.w
    assert {k: v for k, v in nodata[0].tuser.items() if v} == dict(nodata=1, abort=1, abort_tag=3)
    assert cws[1]["state"] == "aborted" and cws[1]["abort"] == "gap"
    assert cws[2]["state"] == "aborted" and cws[2]["abort"] == "gap"

    # the remainder of an aborted codeword passes through, and so does its head
    beats = [out for out in outputs if not out.nodata]
    symbols = [s for out in beats for s in out.data]
    start = items[1]["first_beat"] * build.w + items[1]["start_idx"]
    assert symbols[start:start + 255] == received[1]
    assert cws[3]["state"] == "decoded" and cws[3]["released"] == words[3]
    assert not any(out.tuser["abort"] for out in beats)

    # idle cycles only count inside a codeword
    assert sum(1 for out in outputs if out.edge - LATENCY in idle_edges) == 2


def test_rx_strobe_abort():
    build = BUILDS["small"]
    rng = np.random.default_rng(23)
    first = Profile(255, 223, 16, tag=1)
    code = RsCode(build, first)
    words = [code.encode(random_message(build, first, rng)) for _ in range(2)]
    received = [channel.add_symbol_errors(word, 3, rng, build.field) for word in words]
    stream, items = stream_of(build, rng, [(received[0][:100], {}), (received[1], {})])
    schedule = stream.cycles()
    rx = RxModel(build, first)
    pcs.feed(rx, schedule, first_edge=0)
    outputs = rx.outputs()
    cws = rx.codewords()

    # strobe at beat 6 index 4: symbols 0 to 3 close the first codeword uncorrected
    assert items[1]["first_beat"] == 6 and items[1]["start_idx"] == 4
    assert {k: v for k, v in outputs[6].tuser.items() if v} == dict(
        sop=1, sop_idx=4, sop_tag=1, abort=1, abort_tag=1)
    assert cws[0]["state"] == "aborted" and cws[0]["abort"] == "strobe"
    assert cws[0]["received"] == received[0][:100]
    assert [s for out in outputs[:7] for s in out.data][:100] == received[0][:100]
    assert cws[1]["state"] == "decoded" and cws[1]["released"] == words[1]


def test_rx_rejected_strobes():
    build = BUILDS["small"]
    w = build.w
    rng = np.random.default_rng(24)
    first = Profile(255, 223, 16, tag=1)
    second = Profile(200, 190, 5, tag=2)
    code = RsCode(build, first)
    word = code.encode(random_message(build, first, rng))

    stream = pcs.PcsStream(build, rng)
    stream.add(word[:40])
    stream.strobe(w + 4)
    stream.fill(2 * w)
    stream.strobe(0, kind=1)
    stream.fill(w)
    stream.add(word[:40])
    stream.fill(w)
    stream.strobe(5, kind=1)
    stream.fill(w)
    stream.strobe(63)
    schedule = stream.cycles()
    strobe_beats = [i for i, item in enumerate(schedule) if item["sop"]]
    assert strobe_beats == [0, 2, 4, 5, 9, 10]

    # the commit lands while the first codeword is open
    rx = RxModel(build, first)
    rx.commit(1, second)
    pcs.feed(rx, schedule, first_edge=0)
    found = marks(rx.outputs())
    base = LATENCY

    # a rejected strobe adopts the pending profile, and with sop_idx at or above W it leaves the
    # whole beat to the codeword it aborts
    assert found[base + 2] == dict(rej=1, sop_idx=w + 4, sop_tag=2, abort=1, abort_tag=1)
    assert found[base + 4] == dict(rej=1, sop_kind=1, sop_tag=2)
    assert found[base + 5] == dict(sop=1, sop_idx=8, sop_tag=2)

    # a header strobe not at symbol 0 aborts the open codeword after its first five symbols
    assert found[base + 9] == dict(rej=1, sop_idx=5, sop_kind=1, sop_tag=2, abort=1, abort_tag=2)
    assert found[base + 10] == dict(rej=1, sop_idx=63, sop_tag=2)
    assert set(found) == {base + b for b in strobe_beats}

    cws = rx.codewords()
    assert [len(cw["received"]) for cw in cws] == [3 * w, 3 * w + 8 + 5]
    assert [cw["abort"] for cw in cws] == ["strobe", "strobe"]
    assert len(rx.rejected()) == 4

    # outside every codeword the data passes through
    released = [s for out in rx.outputs() for s in out.data]
    assert released == [s for item in schedule for s in item["hard"]]

    # framing counts each abort and each rej
    reg = RegModel(build)
    for out in rx.outputs():
        reg.release(out)
    assert reg.read(regmap.CNT_FRAMING) == (6, False)
    assert reg.read(regmap.IRQ_STATUS) == (regmap.IRQ_FRAMING, False)


@pytest.mark.parametrize("commit_offset", [0, -1, -2])
def test_rx_profile_switch_split_beat(commit_offset):
    """Commit at the strobe's edge keeps the old profile, one edge before adopts the new one."""
    build = BUILDS["small"]
    rng = np.random.default_rng(25)
    first = Profile(255, 223, 16, tag=1)
    second = Profile(181, 171, 5, tag=7)
    codes = {p.tag: RsCode(build, p) for p in (first, second)}
    messages = [rng.integers(0, build.order, 223).tolist() for _ in range(3)]

    adopted = second if commit_offset < 0 else first
    plan = [first, adopted, second]
    words = [codes[p.tag].encode(msg[:p.k]) for p, msg in zip(plan, messages)]
    received = [channel.add_symbol_errors(word, p.t, rng, build.field) for word, p in zip(words, plan)]
    stream, items = stream_of(build, rng, [(r, {}) for r in received])
    schedule = stream.cycles()

    # second strobe shares beat 15 with the end of the first codeword
    assert items[1]["first_beat"] == 15 and items[1]["start_idx"] == 15
    rx = RxModel(build, first)
    rx.commit(10, first)
    rx.commit(15 + commit_offset, second)
    pcs.feed(rx, schedule, first_edge=0)
    outputs = rx.outputs()
    found = marks(outputs)
    assert found[LATENCY + 15] == dict(eop=1, eop_idx=14, eop_tag=1, corr_cnt=16, sop=1, sop_idx=15,
                                       sop_tag=adopted.tag)
    cws = rx.codewords()
    assert [cw["tag"] for cw in cws] == [p.tag for p in plan]
    assert [cw["released"] for cw in cws] == words
    assert [cw["corr_cnt"] for cw in cws] == [p.t for p in plan]
    end = 255 + adopted.n - 1
    assert found[LATENCY + end // 16]["eop_idx"] == end % 16
    assert rx.current_profile == second and rx.pending is None


def test_rx_commit_rules():
    build = BUILDS["small"]
    rng = np.random.default_rng(26)
    profiles_ = [Profile(255, 223, 16, tag=i) for i in range(5)]
    rx = RxModel(build, profiles_[0])

    # two commits before a start: the later is adopted
    rx.commit(1, profiles_[1])
    rx.commit(2, profiles_[2])
    assert rx.pending == profiles_[2]
    word = RsCode(build, profiles_[0]).encode(random_message(build, profiles_[0], rng))
    stream = pcs.PcsStream(build, rng)
    stream.add(word, skip_beats=5)
    stream.add(word)
    schedule = stream.cycles()

    # with nothing open the pending profile becomes current
    rx.finish(3)
    assert rx.current_profile == profiles_[2] and rx.pending is None

    # while a codeword is open it waits for the next strobe, which is at edge 13 + 15
    assert schedule[5]["sop"] and schedule[20]["sop"] and schedule[20]["sop_idx"] == 15
    rx.commit(14, profiles_[3])
    pcs.feed(rx, [None] * 4 + schedule, first_edge=4)
    cws = rx.codewords()
    assert [cw["tag"] for cw in cws] == [2, 3]
    assert rx.current_profile == profiles_[3] and rx.pending is None

    # datapath reset takes the last committed profile and drops unsampled output
    rx.commit(50, profiles_[4])
    rx.reset(60)
    assert rx.current_profile == profiles_[4] and not rx.outputs()


def test_rx_status_sampling_edge():
    """STATUS read at edge r shows the commits, starts and ends of edge r - 2 and earlier."""
    build = BUILDS["small"]
    rng = np.random.default_rng(27)
    first = Profile(255, 223, 16, tag=1)
    second = Profile(181, 171, 5, tag=7)
    third = Profile(200, 180, 10, tag=9)
    words = [RsCode(build, p).encode(random_message(build, p, rng)) for p in (first, second)]
    stream, items = stream_of(build, rng, [(word, {}) for word in words])
    assert items[1]["first_beat"] == 15 and items[1]["start_idx"] == 15
    reg = RegModel(build)
    rx = RxModel(build, first)
    reg.attach("rx", rx)

    # a commit at edge 10 inside the first codeword, adopted by the start in the beat of edge 15
    rx.commit(10, second)
    end = pcs.feed(rx, stream.cycles(), first_edge=0)
    status = {edge: reg.read(regmap.STATUS, edge=edge)[0] for edge in range(10, 18)}
    assert status[11] == 1 and status[12] == 1 << 16 | 1
    assert status[16] == 1 << 16 | 1 and status[17] == 7

    # with nothing open a commit is adopted at once, so the read two edges later shows it
    rx.commit(end + 3, third)
    rx.finish(end + 10)
    assert reg.read(regmap.STATUS, edge=end + 4)[0] == 7
    assert reg.read(regmap.STATUS, edge=end + 5)[0] == 9
    assert reg.read(regmap.STATUS)[0] == 9


def test_rx_reset_keeps_edge_beat():
    """rst_n seen at edge X: the output beat sampled at X completes and counts, later beats are dropped."""
    build = BUILDS["small"]
    rng = np.random.default_rng(28)
    profile = Profile(255, 223, 16, tag=5)
    code = RsCode(build, profile)
    words = [code.encode(random_message(build, profile, rng)) for _ in range(3)]
    words[1] = channel.add_symbol_errors(words[1], 2, rng, build.field)
    stream, items = stream_of(build, rng, [(word, {}) for word in words])
    rx = RxModel(build, profile)
    pcs.feed(rx, stream.cycles(), first_edge=0)

    # the second codeword ends in beat 31, and rst_n is first seen at its release
    end = (2 * profile.n - 1) // build.w
    cut = end + LATENCY
    rx.reset(cut)
    outputs = rx.outputs()
    assert [out.edge for out in outputs] == [LATENCY + beat for beat in range(end + 1)]
    assert outputs[-1].tuser["eop"] and outputs[-1].tuser["corr_cnt"] == 2

    reg = RegModel(build)
    for out in outputs:
        reg.release(out)
    assert reg.read(regmap.CNT_CW, edge=cut) == (1, False)
    assert reg.read(regmap.CNT_CW, edge=cut + 1) == (2, False)
    assert reg.read(regmap.CNT_CORR) == (2, False)


# transmit model
@pytest.mark.parametrize("commit_offset", [0, -1])
def test_tx_switch(commit_offset):
    build = BUILDS["small"]
    w = build.w
    rng = np.random.default_rng(31)
    first = Profile(200, 180, 10, tag=4)
    second = Profile(255, 225, 15, tag=5)
    symbols = rng.integers(0, build.order, 40 * w).tolist()

    # the second message starts at symbol 180, in the beat of edge 100 + 11
    tx = TxModel(build, first)
    tx.commit(111 + commit_offset, second)
    for beat in range(40):
        tx.beat(100 + beat, symbols[beat * w:(beat + 1) * w])

    plan = [first, second if commit_offset < 0 else first]
    position = 0
    expected = []
    while True:
        profile = plan[len(expected)] if len(expected) < 2 else second
        if position + profile.k > len(symbols):
            break
        message = symbols[position:position + profile.k]
        expected.append((profile.tag, RsCode(build, profile).encode(message)))
        position += profile.k
    assert tx.codewords() == expected

    # output packing: full beats, codewords back to back
    stream = [s for _, word in expected for s in word]
    beats = tx.out_beats()
    assert len(beats) >= len(stream) // w
    starts = list(itertools.accumulate([0] + [len(word) for _, word in expected]))[:-1]
    for index, (data, tuser) in enumerate(beats[:len(stream) // w]):
        assert data == stream[index * w:(index + 1) * w]
        hits = [s for s in starts if index * w <= s < (index + 1) * w]
        if hits:
            tag = expected[starts.index(hits[0])][0]
            assert tuser == dict(sop=1, sop_idx=hits[0] % w, tag=tag)
        else:
            assert tuser == dict(sop=0, sop_idx=0, tag=0)


def test_tx_status_sampling_edge():
    build = BUILDS["small"]
    w = build.w
    rng = np.random.default_rng(32)
    first = Profile(200, 180, 10, tag=4)
    second = Profile(255, 225, 15, tag=5)
    reg = RegModel(build)
    tx = TxModel(build, first)
    reg.attach("tx", tx)

    # the first message ends and the second starts in the beat of edge 111, the commit completes
    # at edge 104
    tx.commit(104, second)
    for beat in range(14):
        tx.beat(100 + beat, rng.integers(0, build.order, w).tolist())
    assert [m["start_edge"] for m in tx.messages()] == [100, 111]
    # the transmit commit shows from edge 107, the start's adoption from 113
    edges = (105, 106, 107, 112, 113)
    status = {edge: reg.read(regmap.STATUS, edge=edge)[0] for edge in edges}
    assert status == {105: 4 << 8, 106: 4 << 8, 107: 4 << 8 | 1 << 17, 112: 4 << 8 | 1 << 17, 113: 5 << 8}


def test_status_commit_edges():
    """A read at edge r shows receive commits of r - 2 and transmit commits of r - 3, adopted at
    once with nothing open."""
    build = BUILDS["small"]
    first = Profile(200, 180, 10, tag=4)
    second = Profile(255, 225, 15, tag=5)
    reg = RegModel(build)
    rx, tx = RxModel(build, first), TxModel(build, first)
    reg.attach("rx", rx)
    reg.attach("tx", tx)
    rx.commit(20, second)
    tx.commit(20, second)
    status = [reg.read(regmap.STATUS, edge=edge)[0] for edge in (21, 22, 23)]
    assert status == [4 << 8 | 4, 4 << 8 | 5, 5 << 8 | 5]
    assert reg.status("tx", 22) == (first, None) and reg.status("tx", 23) == (second, None)
    assert tx.current_profile == second


@pytest.mark.parametrize("commit_edge, status", [
    (104, {110: 4 << 8 | 1 << 17, 112: 4 << 8 | 1 << 17, 113: 5 << 8}),
    (109, {111: 4 << 8, 112: 4 << 8 | 1 << 17, 113: 5 << 8}),
    (110, {111: 4 << 8, 112: 4 << 8, 113: 5 << 8}),
])
def test_tx_adopt_at_message_end(commit_edge, status):
    """A message that ends on a beat boundary with no input after it adopts the pending profile at
    the edge after its last beat, and the next message carries it. A commit at the edge of the
    last beat shows in STATUS together with its adoption, so never as pending."""
    build = BUILDS["small"]
    w = build.w
    rng = np.random.default_rng(33)
    first = Profile(200, 176, 12, tag=4)
    second = Profile(255, 225, 15, tag=5)
    reg = RegModel(build)
    tx = TxModel(build, first)
    reg.attach("tx", tx)

    # eleven beats from edge 100 end the message at edge 110
    tx.commit(commit_edge, second)
    for beat in range(first.k // w):
        tx.beat(100 + beat, rng.integers(0, build.order, w).tolist())
    assert {edge: reg.read(regmap.STATUS, edge=edge)[0] for edge in status} == status
    tx.finish(120)
    assert tx.current_profile == second and tx.pending is None
    assert tx.status(110) == (first, second if commit_edge < 110 else None)
    assert tx.status(111) == (second, None)

    tx.beat(130, rng.integers(0, build.order, w).tolist())
    assert [(m["start_edge"], m["end_edge"], m["tag"]) for m in tx.messages()] == [(100, 110, 4), (130, None, 5)]


def test_rx_adopt_after_codeword_end():
    """A codeword that ends on a beat boundary with no strobe after it adopts the pending profile
    at the next edge."""
    build = BUILDS["small"]
    w = build.w
    rng = np.random.default_rng(35)
    first = Profile(13 * w, 13 * w - 32, 16, tag=2)
    second = Profile(200, 180, 10, tag=3)
    reg = RegModel(build)
    rx = RxModel(build, first)
    reg.attach("rx", rx)
    word = RsCode(build, first).encode(random_message(build, first, rng))
    stream, items = stream_of(build, rng, [(word, {})])
    rx.commit(104, second)
    end = pcs.feed(rx, stream.cycles(), first_edge=100 - items[0]["first_beat"]) - 1
    assert rx.codewords()[0]["start_edge"] == 100 and end == 112
    rx.finish(end + 10)
    status = {edge: reg.read(regmap.STATUS, edge=edge)[0] for edge in (end + 2, end + 3)}
    assert status == {end + 2: 1 << 16 | 2, end + 3: 3}


def test_presetn_handover_edge():
    """The reset profile is committed two edges after presetn is released inside the block, which
    is the second edge that samples the port high, so a start at that edge keeps the old profile."""
    build = BUILDS["small"]
    w = build.w
    rng = np.random.default_rng(34)
    reset = build.reset_profile
    running = Profile(200, 180, 10, tag=6)
    assert regmap.release_edge(50) == 51 and regmap.handover_edge(50) == 53

    # the open message ends four symbols into the beat of the next start
    for start in range(50, 57):
        tx = TxModel(build, running)
        tx.commit(regmap.handover_edge(50), reset)
        for edge in range(start - 11, start + 1):
            tx.beat(edge, rng.integers(0, build.order, w).tolist())
        opened = [(m["start_edge"], m["tag"]) for m in tx.messages()]
        assert opened == [(start - 11, running.tag), (start, (running if start <= 53 else reset).tag)]

        rx = RxModel(build, running)
        rx.registers_reset(46, reset)
        rx.commit(regmap.handover_edge(50), reset)
        word = RsCode(build, running).encode(random_message(build, running, rng))
        stream, items = stream_of(build, rng, [(word, {})])
        pcs.feed(rx, stream.cycles(), first_edge=start - items[0]["first_beat"])
        assert rx.codewords()[0]["start_edge"] == start
        assert rx.codewords()[0]["tag"] == (running if start <= 53 else reset).tag


# registers
def write_profile(reg, profile):
    assert reg.write(regmap.PROF_NK, profile.nk_word()) is False
    assert reg.write(regmap.PROF_CTL, profile.ctl_word()) is False


@pytest.mark.parametrize("name", ["large", "small"])
def test_reg_map(name):
    build = BUILDS[name]
    reg = RegModel(build)
    reset = build.reset_profile
    assert reg.read(regmap.ID) == (0xC5EC << 16 | build.m << 8 | build.w, False)
    assert reg.read(regmap.BUILD) == (build.n_max | build.eta_max << 12 | 32 << 16 | 4 << 24, False)
    assert reg.read(regmap.PROF_NK) == (reset.n | reset.k << 16, False)
    assert reg.read(regmap.PROF_CTL) == (reset.t, False)
    assert reg.read(regmap.STATUS) == (0, False)
    assert reg.read(regmap.LIMITS) == (4 | 16 << 8 | 24 << 16 | 384 << 23, False)
    for address in (0x00C, 0x011, 0x028, 0x058, 0x1FFC, 0x2FFC, 0x3000):
        assert reg.read(address) == (0, True)
        assert reg.write(address, 0xFFFFFFFF) is True
    assert reg.write(regmap.ID, 0) is False and reg.read(regmap.ID)[0] >> 16 == 0xC5EC
    assert reg.read(regmap.COMMIT) == (0, False) and reg.read(regmap.CNT_CLEAR) == (0, False)

    # byte strobes
    reg.write(regmap.PROF_CTL, 0xAB00_0000, strb=0x8)
    assert reg.read(regmap.PROF_CTL) == (0xAB00_0000 | reset.t, False)
    reg.write(regmap.PROF_NK, 0xFFFF_FFFF, strb=0x1)
    assert reg.read(regmap.PROF_NK) == (reset.k << 16 | (reset.n & 0x300) | 0xFF, False)


@pytest.mark.parametrize("name", ["large", "small"])
def test_reg_commit_checks(name):
    build = BUILDS[name]
    w = build.w
    reg = RegModel(build)
    low = 11 * w
    good = Profile(low, low - 2, 1, eta=build.eta_max, soft_en=1, tag=0x5A)
    refused = [
        Profile(low - 1, low - 3, 1),
        Profile(build.n_max + 1, build.n_max - 1, 1),
        Profile(low, low, 0),
        Profile(low, low - 34, 17),
        Profile(low, low - 4, 1),
        Profile(low, low - 2, 1, eta=build.eta_max + 1),
        Profile(low, low - 2, 1, hbank=1),
        Profile(low, low - 2, 1, hbank=2),
        Profile(low, low - 2, 1, hbank=3),
    ]
    for profile in refused:
        assert not profile.check(build)
        write_profile(reg, profile)
        assert reg.write(regmap.COMMIT, 3) is True
        assert reg.committed("rx") == reg.committed("tx") == build.reset_profile
        assert reg.read(regmap.STATUS) == (0, False)
    write_profile(reg, good)
    assert good.check(build)
    assert reg.write(regmap.COMMIT, 0) is False
    assert reg.read(regmap.STATUS) == (0, False)
    assert reg.write(regmap.COMMIT, 1) is False
    assert reg.committed("rx") == good and reg.committed("tx") == build.reset_profile
    assert reg.read(regmap.STATUS) == (1 << 16, False)
    reg.adopt("rx")
    assert reg.read(regmap.STATUS) == (0x5A, False)
    assert Profile(build.n_max, build.n_max - 32, 16).check(build)


def beat_with(edge, **fields):
    tuser = unpack_rx_tuser(pack_rx_tuser(fields))
    return RxOut(edge, fields.get("nodata", 0), [0] * 16, tuser)


def test_reg_counters_and_irq():
    build = BUILDS["small"]
    reg = RegModel(build)
    reg.write(regmap.IRQ_ENABLE, 0xF)
    reg.release(beat_with(10, eop=1, corr_cnt=7))
    reg.release(beat_with(11, eop=1, uncorr=1, abort=1))
    reg.release(beat_with(12, nodata=1, abort=1))
    reg.release(beat_with(13, eop=1, corr_cnt=5, sop=1))

    # a read in the cycle of an event returns the value before it
    assert reg.read(regmap.CNT_CW, edge=13) == (2, False)
    assert reg.read(regmap.CNT_CORR, edge=13) == (7, False)
    assert reg.read(regmap.CNT_FAIL) == (1, False)
    assert reg.read(regmap.CNT_FRAMING) == (2, False)
    assert reg.read(regmap.CNT_CORR) == (12, False)
    assert reg.read(regmap.IRQ_STATUS) == (regmap.IRQ_UNCORR | regmap.IRQ_FRAMING, False)
    assert reg.irq()

    # clear and event in one cycle: the counter holds the event's increment
    reg.release(beat_with(20, eop=1, corr_cnt=3))
    reg.write(regmap.CNT_CLEAR, 0x7F, edge=20)
    assert reg.read(regmap.CNT_CW, edge=21) == (1, False)
    assert reg.read(regmap.CNT_CORR) == (3, False)
    assert reg.read(regmap.CNT_FRAMING) == (0, False)

    # the same with the event given first
    reg.release(beat_with(30, eop=1, corr_cnt=4))
    reg.write(regmap.CNT_CLEAR, 0x3, edge=30)
    assert reg.read(regmap.CNT_CW) == (1, False) and reg.read(regmap.CNT_CORR) == (4, False)

    # a one clears an irq bit, an event in the same cycle keeps it
    reg.release(beat_with(40, rej=1))
    reg.write(regmap.IRQ_STATUS, 0xF, edge=40)
    assert reg.read(regmap.IRQ_STATUS) == (regmap.IRQ_FRAMING, False)
    reg.write(regmap.IRQ_STATUS, regmap.IRQ_FRAMING)
    assert reg.read(regmap.IRQ_STATUS) == (0, False) and not reg.irq()
    reg.release(beat_with(50, eop=1, timeout=1, uncorr=1))
    reg.write(regmap.IRQ_ENABLE, regmap.IRQ_OVERRUN)
    assert not reg.irq()
    reg.write(regmap.IRQ_ENABLE, regmap.IRQ_TIMEOUT)
    assert reg.irq()

    # saturation
    reg.counters[regmap.CNT_CORR] = (1 << 32) - 3
    reg.release(beat_with(60, eop=1, corr_cnt=100))
    assert reg.read(regmap.CNT_CORR) == ((1 << 32) - 1, False)

    # presetn clears counters and irq, the datapath will take the reset profile
    reg.reset(datapath=False)
    assert reg.read(regmap.CNT_CW) == (0, False) and reg.read(regmap.IRQ_STATUS) == (0, False)
    assert reg.read(regmap.STATUS)[0] >> 16 & 3 == 3


def test_reg_status_from_models():
    build = BUILDS["small"]
    reg = RegModel(build)
    rx = RxModel(build, build.reset_profile)
    reg.attach("rx", rx)
    profile = Profile(200, 190, 5, tag=0x33)
    write_profile(reg, profile)
    assert reg.write(regmap.COMMIT, 1) is False
    rx.commit(5, reg.committed("rx"))
    assert reg.read(regmap.STATUS) == (1 << 16, False)
    rx.finish(8)
    assert reg.read(regmap.STATUS) == (0x33, False)


BANK0 = regmap.HBANK_BASE[0]


def bank_bench(build, named):
    """Bank 0 valid with the (15,9) header code, and `named` committed to the receive side at edge 5."""
    reg = RegModel(build)
    rx = RxModel(build, build.reset_profile)
    reg.attach("rx", rx)
    for offset, value in bank_writes(header_code(15, 9), TARGET):
        assert reg.write(BANK0 + offset, value, edge=1) is False
    assert reg.write(BANK0 + CTRL, 1, edge=2) is False
    commit_rx(reg, rx, named, 5)
    return reg, rx


def commit_rx(reg, rx, profile, edge):
    """Shadow writes at the two edges before `edge` and the COMMIT write completing at it."""
    reg.write(regmap.PROF_NK, profile.nk_word(), edge=edge - 2)
    reg.write(regmap.PROF_CTL, profile.ctl_word(), edge=edge - 1)
    assert reg.write(regmap.COMMIT, 1, edge=edge) is False
    rx.commit(edge, profile)


def in_use_from(reg, first, last):
    return [reg.bank_in_use(0, edge) for edge in range(first, last + 1)]


@pytest.mark.parametrize("follow", ["idle", "strobe"])
def test_bank_in_use_edge_at_adoption(follow):
    """A write at edge r sees the adoptions of edge r - 2. A codeword end at e adopts at e + 1,
    which frees the bank for writes from e + 3, and a strobe in the beat of e adopts at e, which
    frees it from e + 2."""
    build = BUILDS["small"]
    rng = np.random.default_rng(33)
    named = Profile(200, 190, 5, hbank=1, tag=1)
    other = replace(named, hbank=0, tag=2)
    reg, rx = bank_bench(build, named)

    # the codeword of edges 10 to 22 ends in beat 12, the next one starts in that beat or later
    code = RsCode(build, named)
    entries = [(code.encode(random_message(build, named, rng)), {})]
    if follow == "strobe":
        entries.append((code.encode(random_message(build, named, rng)), {}))
    stream, items = stream_of(build, rng, entries)
    end = 10 + (named.n - 1) // build.w
    commit_rx(reg, rx, other, 15)
    pcs.feed(rx, stream.cycles(), first_edge=10, finish_idles=20)
    assert [cw["tag"] for cw in rx.codewords()] == [1, 2][:len(entries)]
    assert reg.committed("rx") == other

    # STATUS and the bank agree on the edge
    free = end + (3 if follow == "idle" else 2)
    status = [reg.read(regmap.STATUS, edge=edge)[0] & 0x100FF for edge in range(end + 1, end + 4)]
    assert status == [1 << 16 | 1 if edge < free else 2 for edge in range(end + 1, end + 4)]
    assert in_use_from(reg, end - 1, end + 3) == [edge < free for edge in range(end - 1, end + 4)]

    # CTRL refused at the edge before and taken at the first free edge
    assert reg.write(BANK0 + CTRL, 0, edge=free - 1) is True
    assert reg.read(BANK0 + CTRL) == (1, False)
    assert reg.write(BANK0 + CTRL, 0, edge=free) is False
    assert reg.read(BANK0 + CTRL) == (0, False)
    assert not reg.read(regmap.STATUS)[0] >> regmap.STATUS_BANK_VALID & 1


def header_at(reg, rx, levels, start):
    """A one-beat (15,9) header at edge `start` with idle cycles after it."""
    symbols, flat = pack_header(levels, rx.build.m)
    stream = pcs.PcsStream(rx.build, np.random.default_rng(35))
    stream.add(symbols, levels=flat, kind=1, start_idx=0)
    pcs.feed(rx, stream.cycles(), first_edge=start, finish_idles=40)
    record = rx.headers.records()[-1]
    assert record["start_edge"] == record["end_edge"] == start and record["tag"] == 1
    return record


def test_bank_in_use_edge_of_header_search():
    """A header strobe at edge s holds its bank for writes from s + 2, and the profile that named
    the bank covers writes through s + 2, which leaves no gap. A header whose word is a codeword
    ends its decode at s + 2 and holds the bank for writes through s + 7."""
    build = BUILDS["small"]
    code = header_code(15, 9)
    named = Profile(200, 190, 5, hbank=1, tag=1)
    other = replace(named, hbank=0, tag=2)
    reg, rx = bank_bench(build, named)

    # a commit at the strobe's edge, which the header does not adopt, adopted at the header's end
    bits = code.encode(np.random.default_rng(34).integers(0, 2, code.m * code.k))
    start = 20
    commit_rx(reg, rx, other, start)
    record = header_at(reg, rx, [7 if bit else 0 for bit in bits], start)
    assert record["outcome"] == "received" and record["decode_end"] == start + 2
    assert rx.status(start) == (named, other) and rx.status(start + 1) == (other, None)

    assert rx.headers.in_use(0, start - 1) is False and rx.headers.in_use(0, start) is True
    assert in_use_from(reg, start - 1, start + 7) == [True] * 9
    assert reg.bank_in_use(0, start + 8) is False
    assert reg.write(BANK0 + 0x5EC, 0xA5, edge=start + 7) is True
    assert reg.write(BANK0 + CTRL, 0, edge=start + 8) is False
    assert reg.write(BANK0 + 0x5EC, 0xA5, edge=start + 9) is False
    assert reg.read(BANK0 + 0x5EC) == (0xA5, False)


def test_bank_in_use_around_search_end():
    """A searched header holds its bank for writes through five edges after the end of its
    decode, and rst_n ends the hold for writes after its own edge."""
    build = BUILDS["small"]
    code = header_code(15, 9)
    named = Profile(200, 190, 5, hbank=1, tag=1)
    other = replace(named, hbank=0, tag=2)
    reg, rx = bank_bench(build, named)
    _, levels = header_words(code, words=64, ebno_db=3.5, seed=36)
    searched = [row for row in levels if decode(code, row, TARGET).flag != RECEIVED]

    start = 20
    commit_rx(reg, rx, other, start)
    record = header_at(reg, rx, searched[0], start)
    end = record["decode_end"]
    assert record["outcome"] != "received" and end - start > 100
    assert end == start + record["cycles"] - 1
    assert in_use_from(reg, end - 2, end + 6) == [True] * 8 + [False]

    assert reg.write(BANK0 + CTRL, 0, edge=end + 5) is True
    assert reg.read(BANK0 + CTRL) == (1, False)
    assert reg.write(BANK0 + CTRL, 0, edge=end + 6) is False
    assert reg.read(BANK0 + CTRL) == (0, False)
    assert reg.write(BANK0 + 0x5EC, 0x5A, edge=end + 7) is False
    assert reg.read(BANK0 + 0x5EC) == (0x5A, False)

    # rst_n inside the search
    reg, rx = bank_bench(build, named)
    commit_rx(reg, rx, other, start)
    end = header_at(reg, rx, searched[1], start)["decode_end"]
    rx.reset(start + 60)
    assert reg.bank_in_use(0, start + 60) is True and reg.bank_in_use(0, start + 61) is False
    assert end > start + 60


@pytest.mark.parametrize("how", ["strobe", "idle"])
def test_bank_in_use_after_abort(how):
    """A two-beat header on bank 0 aborted at edge A, by a payload strobe in its second beat or in
    its ninth idle cycle, holds the bank for writes through A + 5 although the receive side has
    left the bank at A."""
    build = BUILDS["small"]
    rng = np.random.default_rng(37)
    code = header_code(31, 27)
    named = Profile(200, 190, 5, hbank=1, tag=1)
    other = replace(named, hbank=0, tag=2)
    reg = RegModel(build)
    rx = RxModel(build, build.reset_profile)
    reg.attach("rx", rx)
    for offset, value in bank_writes(code, TARGET):
        assert reg.write(BANK0 + offset, value, edge=1) is False
    assert reg.write(BANK0 + CTRL, 1, edge=2) is False
    commit_rx(reg, rx, named, 5)

    # the commit at the strobe's edge is adopted by the abort
    start = 20
    commit_rx(reg, rx, other, start)
    bits = code.encode(rng.integers(0, 2, code.m * code.k))
    symbols, flat = pack_header([7 if bit else 0 for bit in bits], build.m)
    assert len(symbols) > build.w
    stream = pcs.PcsStream(build, rng)
    if how == "strobe":
        stream.add(symbols[:build.w], levels=flat[:build.w * build.m], kind=1, start_idx=0)
        stream.add(RsCode(build, other).encode(random_message(build, other, rng)), start_idx=0)
        abort = start + 1
    else:
        stream.add(symbols, levels=flat, kind=1, start_idx=0, idle_after_beats={0: 9})
        abort = start + 9
    pcs.feed(rx, stream.cycles(), first_edge=start, finish_idles=40)
    header = rx.codewords()[0]
    assert (header["kind"], header["state"], header["abort"]) == (1, "aborted", how.replace("idle", "gap"))
    assert header["end_edge"] == abort
    assert rx.status(abort) == (other, None)

    assert in_use_from(reg, abort + 2, abort + 6) == [True] * 4 + [False]
    assert reg.write(BANK0 + CTRL, 0, edge=abort + 5) is True
    assert reg.read(BANK0 + CTRL) == (1, False)
    assert reg.write(BANK0 + CTRL, 0, edge=abort + 6) is False
    assert reg.read(BANK0 + CTRL) == (0, False)


@pytest.mark.parametrize("name", ["large", "small"])
def test_overlapping_resets(name):
    """Committed profiles are reset with the register block, whatever the order of the releases."""
    build = BUILDS[name]
    reset = build.reset_profile
    low = 11 * build.w
    before = Profile(low + 20, low, 10, tag=0x41)
    later = Profile(low + 10, low, 5, tag=0x42)

    def bench():
        reg = RegModel(build)
        rx, tx = RxModel(build, reset), TxModel(build, reset)
        reg.attach("rx", rx)
        reg.attach("tx", tx)
        write_profile(reg, before)
        assert reg.write(regmap.COMMIT, 3, edge=5) is False
        rx.commit(5, before)
        tx.commit(5, before)
        rx.finish(9)
        tx.finish(9)
        assert rx.current_profile == tx.current_profile == before
        return reg, rx, tx

    # rst_n released while presetn is asserted: the reset profile at the release, then again at
    # the first boundary after the release of presetn
    reg, rx, tx = bench()
    for model in (rx, tx):
        model.reset(20)
    reg.reset(datapath=False, edge=23)
    for model in (rx, tx):
        assert model.current_profile == reset and model.last_committed == reset
        model.release(26)
        assert model.current_profile == reset and model.pending is None
        model.commit(34, reset)
    rx.finish(40)
    tx.finish(40)
    assert reg.read(regmap.STATUS, edge=40)[0] == 0
    assert reg.status("rx", 36) == (reset, None)

    # presetn released while rst_n is asserted, nothing committed after it
    reg, rx, tx = bench()
    reg.reset(datapath=False, edge=20)
    for model in (rx, tx):
        model.reset(23)
        model.commit(30, reset)
        model.release(36)
        assert model.current_profile == reset and model.pending is None

    # a commit between the release of presetn and the release of rst_n is taken at the release
    reg, rx, tx = bench()
    reg.reset(datapath=False, edge=20)
    for model in (rx, tx):
        model.reset(23)
        model.commit(30, reset)
    write_profile(reg, later)
    assert reg.write(regmap.COMMIT, 3, edge=33) is False
    for model in (rx, tx):
        model.commit(33, later)
        model.release(36)
        assert model.current_profile == later and model.pending is None

    # presetn alone keeps the running profile until a boundary, and a later rst_n alone takes
    # the reset profile although the datapath had not adopted it yet
    reg, rx, tx = bench()
    reg.reset(datapath=False, edge=20)
    assert rx.current_profile == before and reg.committed("rx") == reset
    rx.reset(24)
    rx.release(28)
    assert rx.current_profile == reset
