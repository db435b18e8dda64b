import cocotb
from crs_model import Profile
from crs_model.header import VALID, HeaderSettings, decode
from crs_model.header_bench import CORRELATION, header_words
from crs_model.header_codes import header_code
from crs_model.regs import HBANK_BASE
from crs_model.rx_header import CTRL, ROW_STRIDE, bank_writes

from tb import apb as regs
from tb.traffic import seed_for, setup
from top_header import HeaderPlan, check, header_problems

# the reduced build's Fano contexts and H row words
CONTEXTS = 1
ROW_WORDS = 2


def reduced_bank(code, settings):
    """Bank writes that fit H rows of ROW_WORDS words, descriptor included."""
    return [(offset, value) for offset, value in bank_writes(code, settings)
            if offset >= CTRL or offset % ROW_STRIDE < 4 * ROW_WORDS]


def rescue_word(bench, coder, profile):
    """t + 1 errors, one of them a single weak bit on the least reliable symbol, so the
    one-symbol Chase pattern leaves t errors."""
    rng, m = bench.rng, bench.m
    word = coder.codeword(profile)
    sent = list(word)
    levels = [coder.levels(s, 3) for s in word]
    for number, position in enumerate(rng.sample(range(profile.n), profile.t + 1)):
        if number == 0:
            bit = rng.randrange(m)
            sent[position] ^= 1 << bit
            levels[position] = coder.levels(sent[position], 3)
            levels[position][bit] = 3 if (sent[position] >> bit) & 1 == 0 else 4
        else:
            sent[position] ^= rng.randrange(1, 1 << m)
            levels[position] = coder.levels(sent[position], 2)
    return sent, levels, word


@cocotb.test()
async def reduced_run(dut):
    """Hard decodes with corrections, one Chase rescue and one header decode against the model."""
    bench, registers, coder = await setup(dut, seed_for(1501), 20000)
    build = bench.build
    t = 4
    n = build.n_max
    profile = Profile(n, n - 2 * t, t, build.eta_max, 1, 1, 0x31)
    code = header_code(15, 9)
    settings = HeaderSettings.uniform(CONTEXTS, 256, delta_t=4, bias=-3, table=CORRELATION)

    # bank 0 and the payload profile that names it
    accesses = [(True, HBANK_BASE[0] + o, v, 0xF) for o, v in reduced_bank(code, settings)]
    accesses.append((True, HBANK_BASE[0] + CTRL, 1, 0xF))
    counts = registers.queue(accesses)
    records = [await bench.apb_done(count) for count in counts]
    assert not any(r.slverr for r in records), "bank writes refused"
    await registers.commit(profile, regs.COMMIT_RX)

    # a header word that the search corrects
    _, levels = header_words(code, words=200)
    number = next(i for i in range(len(levels))
                  if decode(code, levels[i], settings).flag == VALID
                  and decode(code, levels[i], settings).cycles > 0)

    traffic = HeaderPlan(bench, coder, profile, code, settings)
    for errors in (1, t, 0, 2, t, 3):
        traffic.payload(errors)
    sent, symbol_levels, clean = rescue_word(bench, coder, profile)
    rescue = traffic.plan.codeword(word=sent, levels=symbol_levels, clean=clean)
    for errors in (t, 1, 2):
        traffic.payload(errors)
    traffic.payload_until(traffic.free)
    header = traffic.header(levels[number], f"header word {number}")
    for errors in (2, t):
        traffic.payload(errors)
    await traffic.run(registers)

    board, failure = await check(bench, registers, coder, "reduced run")
    traffic.plan.check_edges()
    if failure:
        raise failure
    word, user = traffic.plan.released(rescue)
    assert user["rescued"] and not user["uncorr"] and not user["timeout"], f"rescue flags {user}"
    assert word == clean, "rescued to another word"
    assert header["decoded"], "header planned inside a busy window"
    model_record = board.rx.headers.records()[0]
    problems = header_problems(bench, model_record)
    assert not problems, f"header: {'; '.join(problems)}"
    corrected = sum(1 for r in traffic.plan.codewords if not r["kind"] and r["errors"])
    bench.log.info(f"reduced run: {corrected} payload codewords with corrections, one rescue, "
                   f"header word {number} ({model_record['outcome']})")
