from dataclasses import replace

import pytest

from crs_model import Build, Profile, RegModel
from crs_model import regs as regmap
from crs_model.header_bench import TARGET
from crs_model.header_codes import header_code
from crs_model.rx_header import CODE, CTRL, LIMIT, BankDescriptor, bank_writes

BANK = regmap.HBANK_BASE[0]

# lowered limits, with HDR_ROWS below the (15,9) code's 24 rows
LOW = dict(GF_M=8, BEAT_SYMS=16, N_MAX=255, ETA_MAX=1, GF_POLY=0x11D, FCR=1, RESET_N=255,
           RESET_K=239, T_LIMIT=8, ILV_LIMIT=2, HDR_CONTEXTS=3, HDR_ROWS=20, HDR_BITS=64)


def limits(*values):
    return tuple(values) + (0,) * (16 - len(values))


def commit(reg, profile, directions=3):
    assert reg.write(regmap.PROF_NK, profile.nk_word()) is False
    assert reg.write(regmap.PROF_CTL, profile.ctl_word()) is False
    return reg.write(regmap.COMMIT, directions)


def test_shipped_limits():
    for build in (Build.large(), Build.small(), Build.from_parameters({})):
        assert (build.t_limit, build.ilv_limit, build.par_max) == (16, 4, 32)
        assert (build.hdr_contexts, build.hdr_rows, build.hdr_bits) == (16, 24, 384)
        assert RegModel(build).read(regmap.BUILD)[0] >> 16 & 0x3F == 32
    assert Build.from_parameters({}).reset_profile == Build.large().reset_profile


def test_build_parameters():
    build = Build.from_parameters(LOW)
    assert (build.m, build.w, build.eta_max, build.t_limit, build.ilv_limit) == (8, 16, 1, 8, 2)
    assert build.reset_profile == Profile(255, 239, 8)
    assert RegModel(build).read(regmap.BUILD) == (255 | 1 << 12 | 16 << 16 | 4 << 24, False)

    # the reset profile must fit T_LIMIT, as elaboration requires
    with pytest.raises(ValueError):
        Build.from_parameters(dict(LOW, RESET_K=237))


def test_limits_register():
    """LIMITS gives ILV_LIMIT, HDR_CONTEXTS, HDR_ROWS and HDR_BITS, and ignores writes."""
    low = Build.from_parameters(LOW)
    cases = ((Build.large(), 4 | 16 << 8 | 24 << 16 | 384 << 23),
             (Build.small(), 4 | 16 << 8 | 24 << 16 | 384 << 23),
             (low, 2 | 3 << 8 | 20 << 16 | 64 << 23))
    for build, word in cases:
        reg = RegModel(build)
        assert reg.read(regmap.LIMITS) == (word, False)
        assert reg.write(regmap.LIMITS, 0) is False
        assert reg.read(regmap.LIMITS) == (word, False)
        assert reg.read(regmap.BUILD)[0] >> 16 & 0x3F == 2 * build.t_limit


@pytest.mark.parametrize("state", ["free", "valid", "in use"])
def test_limit_above_contexts(state):
    """A LIMIT_y write with y at or above HDR_CONTEXTS keeps nothing and reads zero, with PSLVERR
    exactly when the bank is valid or in use, and leaves the other words as they were."""
    build = Build.from_parameters(LOW)
    reg = RegModel(build)
    code = header_code(7, 3)
    settings = replace(TARGET, limits=TARGET.limits[:3])
    for offset, value in bank_writes(code, settings):
        if offset < 20 * 0x40 and offset % 0x40 < 8 or offset >= CTRL:
            assert reg.write(BANK + offset, value) is False
    if state != "free":
        assert reg.write(BANK + CTRL, 1) is False
    if state == "in use":
        profile = Profile(11 * build.w, 11 * build.w - 4, 2, hbank=1, tag=7)
        assert commit(reg, profile, 1) is False
    before = {offset: reg.read(BANK + offset) for offset in range(0, 0x880, 4)}
    for y in range(3, 16):
        assert reg.write(BANK + LIMIT + 4 * y, 0x1FF) is (state != "free")
        assert reg.read(BANK + LIMIT + 4 * y) == (0, False)
    assert {offset: reg.read(BANK + offset) for offset in range(0, 0x880, 4)} == before
    assert reg.banks[0].descriptor().limits == limits(*settings.limits)


def test_commit_limits():
    build = Build.from_parameters(LOW)
    reg = RegModel(build)
    n = 11 * build.w
    at_t = Profile(n, n - 16, 8, tag=1)
    at_depth = Profile(n, n - 16, 8, tag=2, ilv=1)
    for profile in (Profile(n, n - 18, 9, tag=3), Profile(n, n - 32, 16, tag=4),
                    Profile(n, n - 16, 8, tag=5, ilv=2), Profile(n, n - 18, 9, tag=6, ilv=1)):
        assert not profile.check(build)
        assert commit(reg, profile) is True
        assert commit(reg, profile, 1) is True and commit(reg, profile, 2) is True
        assert commit(reg, profile, 0) is False
        assert reg.read(regmap.STATUS) == (0, False)
        assert reg.committed("rx") == reg.committed("tx") == build.reset_profile
        assert reg.shadow() == profile
    for profile in (at_t, at_depth):
        assert profile.check(build)
        assert commit(reg, profile) is False
        assert reg.committed("rx") == reg.committed("tx") == profile

    # the same profiles on a shipped build
    shipped = Build.small()
    assert all(p.check(shipped) for p in (Profile(n, n - 32, 16), Profile(n, n - 16, 8, ilv=2)))


def test_bank_map_limits():
    build = Build.from_parameters(LOW)
    reg = RegModel(build)
    for row, word, mapped in ((0, 0, True), (0, 1, True), (0, 2, False), (19, 1, True), (20, 0, False),
                              (23, 0, False), (0, 11, False)):
        offset = BANK + row * 0x40 + 4 * word
        assert reg.write(offset, 0x1234_5678) is (not mapped)
        assert reg.read(offset) == ((0x1234_5678, False) if mapped else (0, True))
    shipped = RegModel(Build.small())
    last = BANK + 23 * 0x40 + 44
    assert shipped.write(last, 5) is False and shipped.read(last) == (5, False)

    # LIMIT_y from HDR_CONTEXTS on reads zero and keeps nothing, without an error
    for y in range(16):
        assert reg.write(BANK + LIMIT + 4 * y, 100 + y) is False
        assert reg.read(BANK + LIMIT + 4 * y) == ((100 + y) if y < 3 else 0, False)
    assert reg.banks[0].descriptor().limits == limits(100, 101, 102)


def test_bank_check_limits():
    build = Build.from_parameters(LOW)
    small = Build.small()
    base = BankDescriptor.from_settings(header_code(15, 9), TARGET)
    at_rows = replace(base, k=10, sequences=3, limits=limits(200, 200, 200))
    cases = [
        (at_rows, True, True),
        (replace(at_rows, k=9), False, True),
        (replace(at_rows, sequences=4, limits=limits(200, 200, 200, 200)), False, True),
        (replace(at_rows, sequences=1, limits=limits(200)), True, True),
        (replace(at_rows, m=5, n=31, k=27), False, True),
        (replace(at_rows, m=3, n=7, k=1), True, True),
    ]
    for descriptor, low, shipped in cases:
        for sizes, accepted in ((build, low), (small, shipped)):
            broken = descriptor.check(sizes.hdr_rows, sizes.hdr_bits, sizes.hdr_contexts)
            assert (broken == []) is accepted, descriptor
        assert (descriptor.check() == []) is shipped, descriptor

    # through the registers: refused CTRL leaves the bank invalid and its words as written
    reg = RegModel(build)
    code = header_code(15, 10)
    words = [(o, v) for o, v in bank_writes(code, TARGET) if o >= CTRL]
    words += [(LIMIT + 4 * y, 200) for y in range(16)]
    for offset, value in words:
        assert reg.write(BANK + offset, value) is False
    assert reg.write(BANK + CTRL, 1) is True
    assert reg.read(BANK + CTRL) == (0, False) and reg.read(BANK + CODE)[0] == dict(words)[CODE]
    search = dict(words)[0x808]
    assert reg.write(BANK + 0x808, search & ~0x1F | 3) is False
    assert reg.write(BANK + CTRL, 1) is False
    assert reg.read(regmap.STATUS)[0] >> 18 & 1 == 1
