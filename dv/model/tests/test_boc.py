import numpy as np
import pytest

from mgn_model import boc, cgen, firmware, floatmodel, trk, trksig, wipe
from mgn_model.firmware import pack


# subcarrier tables

def test_boc11_sine_signs():
    phi = np.arange(256)
    sign = boc.subcarrier_sign(phi, 2)
    assert (sign[:128] == 1).all() and (sign[128:] == -1).all()
    assert boc.subcarrier_sign([127, 128, 255, 0], 2).tolist() == [1, -1, -1, 1]


def test_boc11_cosine_signs():
    phi = np.arange(256)
    sign = boc.subcarrier_sign(phi, 2, cosine=True)
    assert (sign[:64] == 1).all() and (sign[64:192] == -1).all() and (sign[192:] == 1).all()
    assert boc.subcarrier_sign([63, 64, 191, 192, 255], 2, cosine=True).tolist() == [1, -1, -1, 1, 1]


@pytest.mark.parametrize("cosine", [False, True])
def test_bit_rule_equals_half_period_rule(cosine):
    phi = np.arange(256)
    for k in range(16):
        exact = boc.subcarrier_sign(phi, k, cosine)
        half_periods = np.floor(phi * k / 256.0 + (0.5 if cosine and k else 0.0)).astype(int)
        expected = np.where(half_periods % 2 == 1, -1, 1) if k else np.ones(256)
        assert (exact == expected).all(), k
        assert (boc.subcarrier(phi / 256.0, k, cosine) == expected).all(), k


def test_no_subcarrier_is_plus_one():
    assert (boc.subcarrier_sign(np.arange(256), 0, True) == 1).all()


def test_code_block_phase_bits():
    chip_rate = (1 << 28) // 3
    g = np.arange(10)
    expected = [((int(x) * chip_rate) % (1 << 28)) >> 20 for x in g]
    assert boc.code_block_phase(g, chip_rate).tolist() == expected
    assert boc.tap_phase([100 << 24, 100 << 24], [128, -128]).tolist() == [228, 228]


# memory image and indexing

def test_pack_and_unpack_chips():
    chips = boc.random_chips(4092, 7)
    words = boc.pack_chips(chips)
    assert len(words) == 128
    assert (boc.unpack_words(words, 4092) == chips).all()
    assert words[0] & 1 == chips[0] and (words[1] >> 3) & 1 == chips[35]
    assert len(boc.pack_chips(np.ones(10230))) == 320


def test_memory_code_chips_across_the_wrap():
    # 32q + 1 chips: the last word holds one chip
    length = 32 * 3 + 1
    chips = boc.random_chips(length, 3)
    memory = boc.Memory(fill=0xFFFFFFFF)
    memory.load(0x1FF0, chips)
    generator = cgen.Generator(boc.memory_fields(length, 0x1FF0), memory=memory)
    assert generator.chips_per_period == length
    first = length - 5
    out = generator.chips(first, 12)
    assert out.tolist() == [int(chips[(first + i) % length]) for i in range(12)]

    # the word after the code is not read: the fill of ones would show there
    assert memory.read(0x1FF0 + 3) == int(chips[96])
    assert (generator.period_chips() == chips).all()


def test_memory_code_from_dict_and_array():
    chips = boc.random_chips(100, 4)
    image = {0x200 + w: word for w, word in enumerate(boc.pack_chips(chips))}
    from_dict = cgen.Generator(boc.memory_fields(100, 0x200), memory=image)
    array = np.zeros(boc.MEM_WORDS, dtype=np.uint64)
    for address, word in image.items():
        array[address] = word
    from_array = cgen.Generator(boc.memory_fields(100, 0x200), memory=array)
    assert (from_dict.period_chips() == chips).all() and (from_array.period_chips() == chips).all()


def test_memory_overlay_across_its_wrap():
    length, overlay_len = 10, 32 * 1 + 1
    overlay = boc.overlay_like(overlay_len, 5)
    memory = boc.Memory()
    memory.load(0x100, boc.random_chips(length, 1))
    memory.load(0x300, overlay)
    generator = cgen.Generator(boc.memory_fields(length, 0x100, 0x300, overlay_len), memory=memory)
    assert generator.overlay_length == overlay_len

    # periods 30 to 36 cross word 0x301 (bit 32 alone) and the wrap to bit 0
    bits = generator.overlay_bits(30 * length, 7 * length)
    expected = [int(overlay[(30 + i // length) % overlay_len]) for i in range(7 * length)]
    assert bits.tolist() == expected


def test_register_overlay_still_applies_in_mode_3():
    memory = boc.Memory()
    fields = dict(boc.memory_fields(8, 0), ovl_en=1, ovl_len=5, overlay=0b10110)
    generator = cgen.Generator(fields, memory=memory)
    assert generator.overlay_bits(0, 40).tolist() == [(0b10110 >> ((i // 8) % 5)) & 1 for i in range(40)]


def test_channel_overlay_period_up_to_eleven_bits():
    length, overlay_len = 4, 1800
    memory = boc.Memory()
    memory.load(0, boc.random_chips(length, 2))
    overlay = boc.overlay_like(overlay_len, 9)
    memory.load(0x40, overlay)
    config = trk.ChannelConfig(fields=boc.memory_fields(length, 0, 0x40, overlay_len), pilot_wipe=True,
                               start_period=1798, memory=memory)
    channel = trk.Channel(config, trk.Start(tick=0, chip=0, code_phase=0, carr_phase=0, carr_freq=0,
                                            code_freq=1 << 30))
    positions = np.arange(-4, 16)
    periods = channel.overlay_period(positions)
    assert periods.tolist() == [(1798 + p // length) % overlay_len for p in positions.tolist()]
    code = 1 - 2 * boc.random_chips(length, 2).astype(int)
    expected = code[positions % length] * (1 - 2 * overlay[periods].astype(int))
    assert channel.replica(positions).tolist() == expected.tolist()


# acquisition code block

@pytest.mark.parametrize("cosine", [False, True])
def test_code_block_carries_the_subcarrier(cosine):
    length = 1023
    chips = boc.random_chips(length, 11)
    memory = boc.Memory()
    memory.load(0x10, chips)
    chip_rate = int(round(length / 2048 * (1 << 28)))
    fields = boc.memory_fields(length, 0x10, boc_k=2, boc_cos=cosine)
    desc = pack(dict(log2n=11, chip_rate=chip_rate, code_phase=100, **fields))
    generator = cgen.Generator(fields, memory=memory)
    block = wipe.code_block(desc, generator)
    for k in range(0, 2048, 37):
        g = k * chip_rate
        chip = chips[(100 + (g >> 28)) % length]
        phi = (g % (1 << 28)) >> 20
        sign = -1 if (((phi * 2) + (128 if cosine else 0)) >> 8) & 1 else 1
        assert block.re[k] == (1 - 2 * int(chip)) * 16384 * sign


# tracking taps

def test_tap_phase_and_sign():
    length = 64
    chips = np.zeros(length, dtype=np.uint8)
    memory = boc.Memory()
    memory.load(0, chips)
    config = trk.ChannelConfig(fields=boc.memory_fields(length, 0, boc_k=2), memory=memory, spacing_el=128,
                               spacing_v=128)
    channel = trk.Channel(config, trk.Start(tick=0, chip=0, code_phase=0, carr_phase=0, carr_freq=0,
                                            code_freq=1 << 30))
    prompt = np.array([10, 10, 10])
    top = np.array([0, 100, 200])
    # E at +128: phi 128 (-1), 228 (-1), 72 (+1); L at -128: phi 128 (-1), 228 (-1), 72 (+1)
    assert channel.tap_replica(prompt, top, 128).tolist() == [-1, -1, 1]
    assert channel.tap_replica(prompt, top, -128).tolist() == [-1, -1, 1]
    assert channel.tap_replica(prompt, top, 0).tolist() == [1, 1, -1]


def test_boc_channel_prompt_correlates():
    chips = boc.random_chips(1023, 21)
    memory = boc.Memory()
    memory.load(0x40, chips)
    signal = trksig.memory_code(chips, boc_k=2, cn0_dbhz=60.0, code_phase=12.25)
    rate = trksig.RATE_20M
    stream = trksig.stream_samples([signal], rate, 0, 20460 * 3, np.random.default_rng(3), noise=False)
    start = trk.start_for(signal, 10, 20.46e6)
    config = trk.ChannelConfig(fields=boc.memory_fields(1023, 0x40, boc_k=2), memory=memory, spacing_el=64,
                               spacing_v=128)
    result = trk.Channel(config, start).run(stream)
    sums = result.dumps[0].sums
    power = [sums[2 * t] ** 2 + sums[2 * t + 1] ** 2 for t in range(5)]
    assert power[2] == max(power)
    # VE and VL sit one half-period out, on the negative side lobes of BOC(1,1)
    assert np.sign(sums[0]) == -np.sign(sums[4]) and np.sign(sums[8]) == -np.sign(sums[4])


# checks

def desc_with(**values):
    base = dict(log2n=11, nrot=1, nsub=1, planes=1, passes=1, p=1, rate=1, g1_len=1, g2_len=1, rot_step=1)
    base.update(values)
    return pack(base)


def test_push_refusals_at_the_limits():
    rate = 1 << 28
    assert firmware.refusal(desc_with(gen_mode=3, chip_rate=rate)) == 0
    assert firmware.refusal(desc_with(gen_mode=3, chip_rate=rate + 1)) == firmware.REFUSE_MEM_RATE
    assert firmware.refusal(desc_with(gen_mode=3, chip_rate=1 << 26, g1_taps=8191 - 127, gen_len=4091)) == 0
    assert firmware.refusal(desc_with(gen_mode=3, chip_rate=1 << 26, g1_taps=8192 - 127,
                                      gen_len=4091)) == firmware.REFUSE_MEM_RANGE
    good = dict(gen_mode=3, chip_rate=1 << 26, ovl_mem=1, ovl_en=1)
    assert firmware.refusal(desc_with(**good, g1_reset=2048, g2_taps=8191 - 63)) == 0
    assert firmware.refusal(desc_with(**good, g1_reset=2049 & 0xFFF, g2_taps=0)) == firmware.REFUSE_MEM_OVL
    assert firmware.refusal(desc_with(**good, g1_reset=0)) == firmware.REFUSE_MEM_OVL
    assert firmware.refusal(desc_with(**good, g1_reset=2048, g2_taps=8192 - 63)) == firmware.REFUSE_MEM_OVL
    assert firmware.refusal(desc_with(chip_rate=1 << 26, ovl_mem=1, g1_reset=1)) == firmware.REFUSE_MEM_OVL
    limit = boc.PUSH_BOC_RATE_MAX
    assert limit == (1 << 27) + (1 << 16)
    assert firmware.refusal(desc_with(chip_rate=1 << 26, boc_k=2)) == 0
    assert firmware.refusal(desc_with(chip_rate=(1 << 26) + 3, boc_k=2)) == 0
    assert firmware.refusal(desc_with(chip_rate=limit // 2, boc_k=2)) == 0
    assert firmware.refusal(desc_with(chip_rate=limit // 2 + 1, boc_k=2)) == firmware.REFUSE_BOC_RATE
    assert firmware.refusal(desc_with(chip_rate=limit // 12, boc_k=12)) == 0
    assert firmware.refusal(desc_with(chip_rate=limit // 12 + 1, boc_k=12)) == firmware.REFUSE_BOC_RATE


def test_mode_3_is_no_gen_refusal():
    assert firmware.refusal(desc_with(gen_mode=3, g1_len=0, g2_len=0, chip_rate=1 << 26)) == 0
    assert firmware.refusal(desc_with(gen_mode=3, ovl_len=21, chip_rate=1 << 26)) == firmware.REFUSE_GEN
    assert firmware.refusal(desc_with(gen_mode=1, g1_len=0, chip_rate=1 << 26)) == firmware.REFUSE_GEN


def test_channel_refusals_at_the_limits():
    fields = boc.memory_fields(4092, 8191 - 127, boc_k=2)
    assert boc.channel_refusal(fields, 1 << 30) == 0
    assert boc.channel_refusal(dict(fields, g1_taps=8192 - 127), 1 << 30) == boc.CHANNEL_MEM_RANGE
    with_overlay = boc.memory_fields(4092, 0, 8191 - 63, 2048, boc_k=2)
    assert boc.channel_refusal(with_overlay, 1 << 30) == 0
    assert boc.channel_refusal(dict(with_overlay, g2_taps=8192 - 63), 1 << 30) == boc.CHANNEL_MEM_OVL
    assert boc.channel_refusal(dict(with_overlay, g1_reset=0), 1 << 30) == boc.CHANNEL_MEM_OVL
    assert boc.channel_refusal(dict(gen_mode=1, gen_len=1022, ovl_mem=1, g1_reset=4), 1 << 30) == boc.CHANNEL_MEM_OVL
    limit = boc.CHANNEL_BOC_RATE_MAX
    assert limit == (1 << 31) + (1 << 20)
    assert boc.channel_refusal(fields, 1 << 30) == 0
    assert boc.channel_refusal(fields, (1 << 30) + 1) == 0
    assert boc.channel_refusal(fields, (1 << 30) + (1 << 19)) == 0
    assert boc.channel_refusal(fields, (1 << 30) + (1 << 19) + 1) == boc.CHANNEL_BOC_RATE
    assert boc.channel_refusal(dict(fields, boc_k=12), limit // 12) == 0
    assert boc.channel_refusal(dict(fields, boc_k=12), limit // 12 + 1) == boc.CHANNEL_BOC_RATE


# MBOC power split on the float layer

@pytest.mark.parametrize("kind, loss", [("cboc", 0.41), ("qmboc", 0.56), ("tmboc", 1.12)])
def test_mboc_loss_with_boc11_replica(kind, loss):
    assert abs(floatmodel.mboc_loss_db(kind) - loss) < 0.01


def test_boc_m_n_half_periods():
    assert boc.boc_m_k(1, 1) == 2 and boc.boc_m_k(6, 1) == 12 and boc.boc_m_k(10, 5) == 4
    with pytest.raises(ValueError):
        boc.boc_m_k(1, 3)
