import functools

import galois
import numpy as np
import pytest
import reedsolo

from crs_model import LATENCY, Build, Profile, RegModel, RsCode, RxModel, RxOut, TxModel
from crs_model import channel, pcs
from crs_model import regs as regmap
from crs_model.chase import chase_decode
from crs_model.profile import deinterleave, interleave, interleave_levels, line_levels
from crs_model.tuser import (RX_TUSER_W, pack_rx_tuser, slot_field, slot_status,
                             unpack_rx_tuser)

BUILDS = {"large": Build.large(), "small": Build.small()}


@functools.lru_cache(maxsize=None)
def reference_field(m, poly):
    return galois.GF(2 ** m, irreducible_poly=poly, primitive_element=2, compile="python-calculate")


@functools.lru_cache(maxsize=None)
def full_code(m, poly, fcr, t):
    period = 2 ** m - 1
    return galois.ReedSolomon(period, period - 2 * t, c=fcr, field=reference_field(m, poly))


def galois_code(build, t):
    return full_code(build.m, build.poly, build.fcr, t)


def reedsolo_codec(build, t):
    return reedsolo.RSCodec(nsym=2 * t, nsize=build.period, fcr=build.fcr, prim=build.poly,
                            generator=2, c_exp=build.m)


def block_profiles(build):
    """Profiles of every depth, the longest block the commit check allows among them."""
    w = build.w
    if build.m == 10:
        return [Profile(545, 515, 15, tag=1), Profile(1023, 991, 16, tag=2, ilv=1),
                Profile(768, 736, 16, tag=3, ilv=2), Profile(544, 514, 15, tag=4, ilv=2),
                Profile(11 * w + 1, 11 * w - 3, 2, tag=5, ilv=1)]
    return [Profile(255, 223, 16, tag=1), Profile(255, 239, 8, tag=2, ilv=1),
            Profile(255, 223, 16, tag=3, ilv=2), Profile(177, 167, 5, tag=4, ilv=2)]


def messages(build, profile, rng):
    return [rng.integers(0, build.order, profile.k).tolist() for _ in range(profile.depth)]


def block_of(build, profile, rng):
    code = RsCode(build, profile)
    return [code.encode(message) for message in messages(build, profile, rng)]


def present(tuser):
    return {name: value for name, value in tuser.items() if value}


# line order and registers
def test_line_order():
    words = [[10 * c + j for j in range(5)] for c in range(4)]
    line = interleave(words)
    assert line[:6] == [0, 10, 20, 30, 1, 11] and line[-1] == 34
    for q, symbol in enumerate(line):
        assert symbol == words[q % 4][q // 4]
    assert deinterleave(line, 4) == words
    assert interleave(words[:1]) == words[0]
    levels = [[c] * 5 * 3 for c in range(2)]
    flat = interleave_levels(levels, 3)
    assert flat[:9] == [0, 0, 0, 1, 1, 1, 0, 0, 0]
    assert line_levels(flat, 2, 3) == levels


@pytest.mark.parametrize("name", ["large", "small"])
def test_commit_rules(name):
    build = BUILDS[name]
    w = build.w
    reg = RegModel(build)
    largest = 64 * w // 4
    accepted, refused = [], [Profile(11 * w, 11 * w - 2, 1, ilv=3)]
    if largest <= build.n_max:
        accepted.append(Profile(largest, largest - 32, 16, ilv=2))
        refused.append(Profile(largest + 1, largest - 31, 16, ilv=2))
    else:
        accepted.append(Profile(build.n_max, build.n_max - 32, 16, ilv=2))
    accepted.append(Profile(build.n_max, build.n_max - 2, 1, ilv=1, tag=7))
    for profile in refused:
        assert not profile.check(build)
        reg.write(regmap.PROF_NK, profile.nk_word())
        reg.write(regmap.PROF_CTL, profile.ctl_word())
        assert reg.shadow() == profile
        assert reg.write(regmap.COMMIT, 3) is True
        assert reg.committed("rx") == build.reset_profile
    for profile in accepted:
        assert profile.check(build)
        reg.write(regmap.PROF_NK, profile.nk_word())
        reg.write(regmap.PROF_CTL, profile.ctl_word())
        assert reg.write(regmap.COMMIT, 3) is False
        assert reg.committed("rx") == reg.committed("tx") == profile

    # ilv sits at bits 21:20 of PROF_CTL, next to reserved bits that read zero
    reg.write(regmap.PROF_CTL, 0xFFFF_FFFF)
    assert reg.read(regmap.PROF_CTL)[0] == 0xFF33_171F
    assert Profile.from_words(0, 0x0020_0000).ilv == 2


def test_tuser_block_fields():
    assert RX_TUSER_W == 101
    assert pack_rx_tuser(dict(eop_ilv=2)) == 2 << 58
    assert pack_rx_tuser(dict(abort_ilv=1)) == 1 << 60
    for slot in (1, 2, 3):
        low = 62 + 13 * (slot - 1)
        assert pack_rx_tuser({slot_field(slot, "corr_cnt"): 0x1FF}) == 0x1FF << low
        assert pack_rx_tuser({slot_field(slot, "uncorr"): 1}) == 1 << (low + 9)
        assert pack_rx_tuser({slot_field(slot, "rescued"): 1}) == 1 << (low + 10)
        assert pack_rx_tuser({slot_field(slot, "timeout"): 1}) == 1 << (low + 11)
        assert pack_rx_tuser({slot_field(slot, "lowconf"): 1}) == 1 << (low + 12)
    word = pack_rx_tuser(dict(corr_cnt=3, slot3_corr_cnt=5, slot3_timeout=1))
    assert slot_status(unpack_rx_tuser(word), 3) == dict(corr_cnt=5, uncorr=0, rescued=0, timeout=1,
                                                          lowconf=0)
    assert slot_status(unpack_rx_tuser(word), 0)["corr_cnt"] == 3


def beat(edge, **fields):
    return RxOut(edge, fields.get("nodata", 0), [0] * 16, unpack_rx_tuser(pack_rx_tuser(fields)))


def test_counters_count_codewords():
    reg = RegModel(BUILDS["small"])
    reg.write(regmap.IRQ_ENABLE, 0xF)
    reg.release(beat(10, eop=1, eop_ilv=2, corr_cnt=3, slot1_corr_cnt=4, slot2_uncorr=1,
                     slot3_rescued=1, slot3_corr_cnt=6))
    reg.release(beat(11, eop=1, eop_ilv=1, uncorr=1, timeout=1, slot1_timeout=1, slot1_uncorr=1,
                     abort=1, abort_ilv=2))
    reg.release(beat(12, nodata=1, abort=1, abort_ilv=1))
    reg.release(beat(13, rej=1, abort=1))
    reg.release(beat(14, eop=1, corr_cnt=2, slot1_corr_cnt=9))
    counters = {name: reg.counter(name) for name in regmap.COUNTER_NAMES.values()}
    assert counters == dict(cw=4 + 2 + 1, corr=3 + 4 + 6 + 2, rescue=1, timeout=2, fail=3,
                            framing=4 + 2 + 2, overrun=0, ers=0, ers_drop=0)
    assert reg.read(regmap.IRQ_STATUS)[0] == regmap.IRQ_UNCORR | regmap.IRQ_TIMEOUT | regmap.IRQ_FRAMING

    # an uncorrectable codeword past slot 0 alone raises the interrupt too
    other = RegModel(BUILDS["small"])
    other.release(beat(5, eop=1, eop_ilv=1, slot1_uncorr=1))
    assert other.read(regmap.IRQ_STATUS)[0] == regmap.IRQ_UNCORR and other.counter("fail") == 1


# codewords of a block checked on their own
@pytest.mark.parametrize("name", ["large", "small"])
def test_transmit_blocks(name):
    build = BUILDS[name]
    w = build.w
    rng = np.random.default_rng(41)
    chain = block_profiles(build)
    tx = TxModel(build, chain[0])
    sent = []
    for profile in chain:
        sent.extend(rng.integers(0, build.order, profile.depth * profile.k).tolist())
    sent.extend(rng.integers(0, build.order, (-len(sent)) % w + w).tolist())
    edge = 100
    position = 0
    for number, profile in enumerate(chain[1:], start=1):
        # each profile is committed while the block before it is still open
        tx.commit(edge, profile)
        while position < sum(p.depth * p.k for p in chain[:number]) - 1:
            tx.beat(edge, sent[position:position + w])
            position += w
            edge += 1
    while position + w <= len(sent):
        tx.beat(edge, sent[position:position + w])
        position += w
        edge += 1

    records = [r for r in tx.messages() if r["codeword"]]
    assert [r["profile"] for r in records] == chain
    offset = 0
    for record in records:
        profile = record["profile"]
        depth = profile.depth
        block = sent[offset:offset + depth * profile.k]
        offset += depth * profile.k
        assert record["message"] == block
        reference = galois_code(build, profile.t)
        codec = reedsolo_codec(build, profile.t)
        for c, word in enumerate(record["codewords"]):
            message = block[c::depth]
            assert word[:profile.k] == message
            assert [int(s) for s in reference.encode(reference.field(message))] == word
            assert list(codec.encode(message)) == word
        line = record["codeword"]
        assert len(line) == depth * profile.n
        assert line[-2 * profile.t * depth:] == interleave([word[profile.k:] for word in record["codewords"]])

    # blocks leave back to back, each marked at its first line symbol with its tag
    stream = [s for r in records for s in r["codeword"]]
    beats = tx.out_beats()
    flat = [s for symbols, _ in beats for s in symbols]
    assert flat[:len(stream)] == stream[:len(flat)]
    starts = [(index * w + user["sop_idx"], user["tag"]) for index, (_, user) in enumerate(beats)
              if user["sop"]]
    expected, position = [], 0
    for record in records:
        expected.append((position, record["tag"]))
        position += len(record["codeword"])
    assert [start for start in starts if start[0] < len(stream)] == \
        [start for start in expected if start[0] < len(flat)]


def receive(build, profile, lines, rng, idles=None, levels=None, current=None):
    """Blocks placed back to back from symbol 0, fed to a fresh model. Returns the model, the
    schedule's items and the output."""
    stream = pcs.PcsStream(build, rng)
    items = []
    for number, line in enumerate(lines):
        placement = dict(idle_after_beats=idles[number]) if idles and idles[number] else {}
        if levels is not None:
            placement["levels"] = levels[number]
        items.append(stream.add(line, **placement))
    stream.fill(build.w)
    rx = RxModel(build, current or profile)
    pcs.feed(rx, stream.cycles(), first_edge=0, finish_idles=12)
    return rx, items, rx.outputs()


def line_symbols(outputs):
    return [s for out in outputs if not out.nodata for s in out.data]


@pytest.mark.parametrize("name", ["large", "small"])
def test_receive_blocks(name):
    build = BUILDS[name]
    rng = np.random.default_rng(42)
    for profile in block_profiles(build)[1:]:
        depth, t = profile.depth, profile.t
        blocks = [block_of(build, profile, rng) for _ in range(3)]
        counts = [[0] * depth, [t] * depth, [t + 1] + [rng.integers(0, t + 1) for _ in range(depth - 1)]]
        received = []
        for words, errors in zip(blocks, counts):
            received.append([channel.add_symbol_errors(word, int(count), rng, build.field)
                             for word, count in zip(words, errors)])
        rx, items, outputs = receive(build, profile, [interleave(r) for r in received], rng)
        reports = rx.codewords()
        assert len(reports) == 3 * depth
        symbols = line_symbols(outputs)
        start = 0
        for number, (words, errors) in enumerate(zip(blocks, counts)):
            ending = next(out for out in outputs if out.edge == items[number]["last_beat"] + LATENCY)
            tuser = ending.tuser
            assert tuser["eop"] and tuser["eop_ilv"] == profile.ilv and tuser["eop_tag"] == profile.tag
            assert tuser["eop_idx"] == items[number]["last_idx"]
            for slot in range(4):
                status = slot_status(tuser, slot)
                if slot >= depth:
                    assert not any(status.values())
                    continue
                report = reports[number * depth + slot]
                assert report["slot"] == slot and report["received"] == received[number][slot]
                if errors[slot] <= t:
                    assert status["uncorr"] == 0 and status["corr_cnt"] == errors[slot]
                    assert report["released"] == words[slot]
                else:
                    assert status["uncorr"] == 1 and report["released"] == received[number][slot]

            # corrections sit at line symbol I·j + c
            released = [r["released"] for r in reports[number * depth:(number + 1) * depth]]
            assert symbols[start:start + profile.span] == interleave(released)
            start += profile.span

        # every block's codewords are independent codewords for galois
        reference = galois_code(build, t)
        for report in reports:
            if not report["uncorr"]:
                syndrome = reference.field([0] * (build.period - profile.n) + report["released"])
                assert not np.any(reference.detect(syndrome))


@pytest.mark.parametrize("name", ["large", "small"])
def test_line_bursts(name):
    build = BUILDS[name]
    rng = np.random.default_rng(43)
    for profile in block_profiles(build)[1:]:
        depth, t = profile.depth, profile.t
        blocks = [block_of(build, profile, rng) for _ in range(2)]
        lines = [interleave(words) for words in blocks]

        # I·t line symbols give each codeword t errors, I·t + 1 give one of them t + 1
        first = int(rng.integers(0, profile.span - depth * t))
        second = int(rng.integers(0, profile.span - depth * t - 1))
        corrupted = [channel.add_burst(lines[0], first, depth * t, rng, build.order),
                     channel.add_burst(lines[1], second, depth * t + 1, rng, build.order)]
        assert channel.burst_counts(first, depth * t, depth) == [t] * depth
        heavy = second % depth
        assert channel.burst_counts(second, depth * t + 1, depth)[heavy] == t + 1
        rx, _, outputs = receive(build, profile, corrupted, rng)
        reports = rx.codewords()
        for slot in range(depth):
            assert reports[slot]["released"] == blocks[0][slot] and reports[slot]["corr_cnt"] == t
            later = reports[depth + slot]
            if slot == heavy:
                assert later["uncorr"] and later["released"] == deinterleave(corrupted[1], depth)[slot]
            else:
                assert not later["uncorr"] and later["released"] == blocks[1][slot]
        assert line_symbols(outputs)[:profile.span] == lines[0]


def test_split_beat_between_depths():
    build = BUILDS["large"]
    w = build.w
    rng = np.random.default_rng(44)
    single = Profile(545, 515, 15, tag=1)
    double = Profile(544, 514, 15, tag=2, ilv=1)
    quad = Profile(545, 525, 10, tag=3, ilv=2)

    # 545 puts the 2-way block on lane 17, then 2 × 544 keeps the 4-way block on lane 17
    word = RsCode(build, single).encode(messages(build, single, rng)[0])
    pair = block_of(build, double, rng)
    four = block_of(build, quad, rng)
    stream = pcs.PcsStream(build, rng)
    items = [stream.add(channel.add_symbol_errors(word, 15, rng, build.field), start_idx=0)]
    received_pair = [channel.add_symbol_errors(x, 15, rng, build.field) for x in pair]
    received_four = [channel.add_symbol_errors(x, 10, rng, build.field) for x in four]
    items.append(stream.add_block(received_pair))
    items.append(stream.add_block(received_four))
    stream.fill(w)
    assert items[1]["start_idx"] == 545 % w and items[2]["start_idx"] == (545 + 1088) % w

    rx = RxModel(build, single)
    rx.commit(2, double)
    rx.commit(14, quad)
    pcs.feed(rx, stream.cycles(), first_edge=0, finish_idles=12)
    outputs = rx.outputs()
    split = outputs[items[1]["first_beat"]].tuser
    assert split["eop"] and split["eop_ilv"] == 0 and split["eop_tag"] == 1 and split["sop_tag"] == 2
    split = outputs[items[2]["first_beat"]].tuser
    assert split["eop_ilv"] == 1 and split["eop_tag"] == 2 and split["sop_tag"] == 3
    assert split["corr_cnt"] == split["slot1_corr_cnt"] == 15 and not split["slot2_corr_cnt"]
    end = outputs[items[2]["last_beat"]].tuser
    assert end["eop_ilv"] == 2 and [slot_status(end, c)["corr_cnt"] for c in range(4)] == [10] * 4
    reports = rx.codewords()
    assert [r["released"] for r in reports] == [word] + pair + four


def test_block_aborts():
    build = BUILDS["small"]
    w = build.w
    rng = np.random.default_rng(45)
    double = Profile(200, 190, 5, tag=6, ilv=1)
    quad = Profile(255, 223, 16, tag=7, ilv=2)
    single = Profile(180, 170, 5, tag=8)

    # a strobe inside a 2-way block, then a gap abort of a 4-way block
    stream = pcs.PcsStream(build, rng)
    first = interleave(block_of(build, double, rng))
    stream.add(first[:150], start_idx=3)
    cut = stream.add(interleave(block_of(build, quad, rng)), idle_after_beats={10: 9})
    stream.fill(w)
    after = stream.add(RsCode(build, single).encode(messages(build, single, rng)[0]), start_idx=0)
    stream.fill(w)
    rx = RxModel(build, double)
    rx.commit(cut["first_beat"] - 2, quad)
    rx.commit(cut["first_beat"] + 3, single)
    pcs.feed(rx, stream.cycles(), first_edge=0, finish_idles=12)
    outputs = rx.outputs()
    marks = [present(out.tuser) for out in outputs if out.tuser["abort"]]
    assert marks[0] == dict(abort=1, abort_tag=6, abort_ilv=1, sop=1, sop_idx=cut["start_idx"],
                            sop_tag=7)
    assert marks[1] == dict(nodata=1, abort=1, abort_tag=7, abort_ilv=2)
    reports = rx.codewords()
    assert [(r["tag"], r["slot"], r["state"]) for r in reports] == [
        (6, 0, "aborted"), (6, 1, "aborted")] + [(7, c, "aborted") for c in range(4)] + [(8, 0, "decoded")]
    assert reports[0]["received"] == first[:150:2] and reports[1]["received"] == first[1:150:2]
    assert outputs[-1].edge >= after["last_beat"] + LATENCY

    # each aborted codeword is one framing error, the end of the single codeword one codeword
    reg = RegModel(build)
    for out in outputs:
        reg.release(out)
    assert reg.counter("framing") == 2 + 4 and reg.counter("cw") == 1


@pytest.mark.parametrize("name", ["large", "small"])
def test_chase_per_codeword(name):
    build = BUILDS[name]
    rng = np.random.default_rng(46)
    t = 4
    n = 768 if build.m == 10 else 255
    profile = Profile(n, n - 2 * t, t, build.eta_max, 1, 0, 9, ilv=2)
    code = RsCode(build, profile)
    words = block_of(build, profile, rng)
    received, levels = [], []
    for word in words:
        sent, level = chase_word(build, code, word, rng)
        received.append(sent)
        levels.append(level)
    line_level = interleave_levels(levels, build.m)
    rx, _, outputs = receive(build, profile, [interleave(received)], rng, levels=[line_level])
    reports = rx.codewords()
    end = next(out for out in outputs if out.tuser["eop"]).tuser
    for slot, report in enumerate(reports):
        expected = chase_decode(code, received[slot], levels[slot], profile.eta)
        assert expected.ok and expected.word == words[slot]
        assert report["chase"].word == expected.word and report["chase"].pattern == expected.pattern
        assert report["levels"] == levels[slot] and report["released"] == words[slot]
        assert slot_status(end, slot) == dict(corr_cnt=expected.changed, uncorr=0, rescued=1,
                                              timeout=0, lowconf=0)


def chase_word(build, code, word, rng):
    """t + 1 errors, one of them a single bit at confidence 0, every other bit at confidence 3."""
    m, t = build.m, code.t
    sent = list(word)
    rows = np.full((code.n, m), 3)
    positions = rng.choice(code.n, t + 1, replace=False).tolist()
    bit = int(rng.integers(m))
    sent[positions[0]] ^= 1 << bit
    rows[positions[0], bit] = 0
    for position in positions[1:]:
        sent[position] ^= int(rng.integers(1, build.order))
        rows[position, :] = 2
    return sent, channel.levels_for(sent, m, rows.reshape(-1))


def test_lrs_ties_within_codeword():
    build = BUILDS["small"]
    rng = np.random.default_rng(47)
    profile = Profile(255, 247, 4, 2, 1, 0, 10, ilv=1)
    code = RsCode(build, profile)
    words = block_of(build, profile, rng)
    m = build.m

    # equal confidences everywhere: the earliest symbols of each codeword are its LRS
    received = [list(word) for word in words]
    for word in received:
        for position in (3, 9, 20, 30, 40):
            word[position] ^= 1
    levels = [channel.levels_for(word, m, 1) for word in received]
    rx, _, _ = receive(build, profile, [interleave(received)], rng,
                       levels=[interleave_levels(levels, m)])
    for report in rx.codewords():
        assert report["chase"].lrs == [0, 1]
