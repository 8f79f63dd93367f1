# ============================================================================
# test_pi0_model.py : cross-checks of the neutral-pion model
# ============================================================================
from dataclasses import replace

import numpy as np
import pytest

from model import cluster, hcal, pi0, selector, showers
from model.config import BankConfig
from model.selector import HADRON, PHOTON, PION, Slot
from tb import fcov
from tb.cases import seeds_of

ROWS, COLS = cluster.ROWS, cluster.COLS
IMAGE_SHAPE = (cluster.IMAGE_ROWS, cluster.IMAGE_COLS)
MASS_TOP = (1 << 31) - 1
FULL_WINDOW = dict(pi0_enable=1, pi0_mass_lo=0, pi0_mass_hi=MASS_TOP)
BX = 0x2C7

# block and address of every chip tower
ROW_INDEX, COLUMN_INDEX = np.indices((ROWS, COLS))
TOWER_BLOCK = 2 * (ROW_INDEX // 8) + COLUMN_INDEX // 8
TOWER_ADDRESS = (ROW_INDEX % 8) * 8 + COLUMN_INDEX % 8


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def maximum(column, row, et, flags=1, upper=0):
    """(block, word) of a maximum at a tower of the chip."""
    block = int(TOWER_BLOCK[row, column])
    address = int(TOWER_ADDRESS[row, column])
    return block, et | address << 10 | flags << 16 | upper << 18


def words_of(*items):
    words = [0] * 8
    for block, word in items:
        assert words[block] == 0, f"block {block} used twice"
        words[block] = word
    return words


def random_words(rng, et_high):
    et = rng.integers(0, et_high, size=8)
    address = rng.integers(0, 64, size=8)
    flags = rng.choice(4, size=8, p=[0.2, 0.5, 0.15, 0.15])
    upper = rng.integers(0, 1 << 14, size=8)
    return [int(et[b] | address[b] << 10 | flags[b] << 16 | upper[b] << 18) for b in range(8)]


# ----------------------------------------------------------------------------
# Independent forms of section 9.8
# ----------------------------------------------------------------------------
def brute_pair(words, min_et):
    """(lead, partner) over every ordered block pair: no photon beats the lead, one the partner."""
    et = np.array([word & 0x3FF for word in words])
    flags = np.array([(word >> 16) & 3 for word in words])
    photon = (flags == 1) & (et > min_et)
    block = np.arange(8)
    found = []
    for lead in range(8):
        for partner in range(8):
            if lead == partner or not (photon[lead] and photon[partner]):
                continue
            above_lead = photon & ((et > et[lead]) | ((et == et[lead]) & (block < lead)))
            tied = (et == et[partner]) & (block < partner)
            above_partner = photon & ((et > et[partner]) | tied)
            if above_lead.sum() == 0 and above_partner.sum() == 1:
                found.append((lead, partner))
    assert len(found) <= 1
    return found[0] if found else None


def tower_position(word, block):
    """(column, row) found in the tower map of section 3.4."""
    rows, columns = np.nonzero((TOWER_BLOCK == block) & (TOWER_ADDRESS == (word >> 10) & 0x3F))
    assert len(rows) == 1
    return int(columns[0]), int(rows[0])


def tower_mass(words, lead, partner):
    lead_column, lead_row = tower_position(words[lead], lead)
    partner_column, partner_row = tower_position(words[partner], partner)
    distance = (lead_column - partner_column) ** 2 + (lead_row - partner_row) ** 2
    return (words[lead] & 0x3FF) * (words[partner] & 0x3FF) * distance


def expected_tag(words, bank):
    if not bank.pi0_enable:
        return None
    found = brute_pair(words, bank.pi0_min_et)
    if found is None:
        return None
    if bank.pi0_mass_lo <= tower_mass(words, *found) <= bank.pi0_mass_hi:
        return found
    return None


def wrapped(value, bits):
    """Two's complement reading of a difference held in ``bits`` bits."""
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def tag_bits(words):
    return [(word >> 26) & 0xF for word in words]


def bits_for(found):
    """Expected bits 29:26 of the eight words."""
    bits = [0] * 8
    if found is not None:
        bits[found[0]] = 1 | found[1] << 1
    return bits


# ----------------------------------------------------------------------------
# Pairing
# ----------------------------------------------------------------------------
def test_random_against_brute_force():
    """photons, pair, mass and tag against the block-pair search and the tower map."""
    cases = {"tagged": 0, "below": 0, "above": 0, "at_lo": 0, "at_hi": 0, "none": 0}
    for seed in seeds_of("test_pi0_model", "random_words"):
        rng = np.random.default_rng(seed)
        for _ in range(400):
            words = random_words(rng, int(rng.choice([6, 64, 1024])))
            min_et = int(rng.choice([0, 0, 3, int(rng.integers(0, 1024))]))
            bank = BankConfig(pi0_enable=int(rng.random() < 0.9), pi0_min_et=min_et)
            want = [b for b in range(8) if (words[b] >> 16) & 3 == 1 and words[b] & 0x3FF > min_et]
            assert pi0.photons(words, bank) == want

            found = brute_pair(words, min_et) if bank.pi0_enable else None
            if found is None:
                assert pi0.pair(words, bank) is None
                assert pi0.tag(words, replace(bank, pi0_mass_hi=MASS_TOP)) is None
                cases["none"] += 1
                continue
            figure = tower_mass(words, *found)
            assert pi0.pair(words, bank) == (*found, figure)
            assert pi0.mass(words, *found) == figure

            # window placed on, beside and around M
            low, high = sorted(int(value) for value in rng.integers(0, MASS_TOP, size=2))
            windows = [(low, high), (figure, figure), (figure + 1, MASS_TOP),
                       (0, max(figure - 1, 0)), (figure, MASS_TOP), (0, figure)]
            for low, high in windows:
                window = replace(bank, pi0_mass_lo=low, pi0_mass_hi=high)
                want = expected_tag(words, window)
                assert pi0.tag(words, window) == want
                assert tag_bits(pi0.tagged(words, window)) == bits_for(want)
                if want is not None:
                    cases["tagged"] += 1
                    cases["at_lo"] += figure == low
                    cases["at_hi"] += figure == high
                else:
                    cases["below" if figure < low else "above"] += 1
    assert min(cases.values()) > 20, cases


def test_worked_example():
    """Section 9.8: ETs 300 and 200 at columns 3 and 12, rows 2 and 9."""
    words = words_of(maximum(3, 2, 300), maximum(12, 9, 200))
    assert (words[0] >> 10) & 0x3F == 2 << 3 | 3
    assert (words[3] >> 10) & 0x3F == 1 << 3 | 4
    bank = BankConfig(pi0_enable=1, pi0_mass_lo=7_800_000, pi0_mass_hi=7_800_000)
    assert pi0.pair(words, bank) == (0, 3, 7_800_000)
    assert pi0.tag(words, bank) == (0, 3)
    assert pi0.tagged(words, bank)[0] == words[0] | 1 << 26 | 3 << 27
    assert pi0.tag(words, replace(bank, pi0_mass_lo=7_800_001, pi0_mass_hi=MASS_TOP)) is None
    assert pi0.tag(words, replace(bank, pi0_mass_lo=0, pi0_mass_hi=7_799_999)) is None


@pytest.mark.parametrize("lead_first", [True, False])
def test_largest_mass(lead_first):
    """ETs 1023 at opposite corners give 1023 x 1023 x 1186, below 2^31."""
    low, high = (1023, 1022) if lead_first else (1022, 1023)
    words = words_of(maximum(0, 0, low), maximum(15, 31, high))
    lead, partner = (0, 7) if lead_first else (7, 0)
    figure = pi0.mass(words, lead, partner)
    assert figure == low * high * (15 * 15 + 31 * 31)
    assert pi0.pair(words, BankConfig(**FULL_WINDOW)) == (lead, partner, figure)

    top = words_of(maximum(0, 0, 1023), maximum(15, 31, 1023))
    assert pi0.mass(top, 0, 7) == 1023 * 1023 * 1186 == 1_241_183_394 < 1 << 31
    assert pi0.tag(top, BankConfig(**FULL_WINDOW)) == (0, 7)
    assert pi0.tag(top, BankConfig(pi0_enable=1, pi0_mass_hi=1_241_183_393)) is None


@pytest.mark.parametrize("lead_column", [0, 15])
def test_wrap_of_signed_differences(lead_column):
    """Columns 0 and 15 give dc = 15 and rows 0 and 31 dr = 31 in either order."""
    partner_column = 15 - lead_column
    words = words_of(maximum(lead_column, 5, 400), maximum(partner_column, 5, 300))
    lead, partner, figure = pi0.pair(words, BankConfig(**FULL_WINDOW))
    assert tower_position(words[lead], lead)[0] == lead_column
    assert figure == 400 * 300 * 225
    assert wrapped(lead_column - partner_column, 4) ** 2 == 1

    lead_row = 0 if lead_column == 0 else 31
    words = words_of(maximum(6, lead_row, 400), maximum(6, 31 - lead_row, 300))
    lead, partner, figure = pi0.pair(words, BankConfig(**FULL_WINDOW))
    assert tower_position(words[lead], lead)[1] == lead_row
    assert figure == 400 * 300 * 961
    assert wrapped(lead_row - (31 - lead_row), 5) ** 2 == 1


def test_ties_go_to_the_lower_block():
    bank = BankConfig(**FULL_WINDOW)
    # equal lead and partner
    words = words_of(maximum(12, 20, 250), maximum(3, 9, 250))
    assert pi0.tag(words, bank) == (2, 5)

    # three equal photons
    words = words_of(maximum(10, 1, 90), maximum(2, 17, 90), maximum(5, 25, 90))
    assert pi0.tag(words, bank) == (1, 4)

    # partner tied with a third photon
    words = words_of(maximum(9, 9, 300), maximum(14, 30, 500), maximum(4, 27, 300))
    assert pi0.tag(words, bank) == (7, 3)


def test_photon_rule():
    """Photon-only flags and an ET above MIN_ET."""
    bank = BankConfig(pi0_min_et=120, **FULL_WINDOW)
    lead = maximum(1, 1, 600)
    for flags in (0, 2, 3):
        words = words_of(lead, maximum(9, 12, 700, flags=flags))
        assert pi0.photons(words, bank) == [0]
        assert pi0.tag(words, bank) is None
    assert pi0.tag(words_of(lead, maximum(9, 12, 120)), bank) is None
    assert pi0.tag(words_of(lead, maximum(9, 12, 121)), bank) == (0, 3)

    # an electron above both photons is passed over
    words = words_of(lead, maximum(9, 12, 200), maximum(14, 28, 900, flags=2))
    assert pi0.tag(words, bank) == (0, 3)


def test_enable_and_photon_count():
    words = words_of(maximum(4, 4, 300), maximum(11, 19, 200))
    assert pi0.tag(words, BankConfig(pi0_enable=0, pi0_mass_hi=MASS_TOP)) is None
    assert pi0.pair(words, BankConfig(pi0_enable=0, pi0_mass_hi=MASS_TOP)) is None
    assert pi0.tag(words_of(maximum(4, 4, 300)), BankConfig(**FULL_WINDOW)) is None
    assert pi0.tag([0] * 8, BankConfig(**FULL_WINDOW)) is None

    # three or more photons pair the two leading ones
    words = words_of(maximum(4, 4, 300), maximum(11, 19, 200), maximum(1, 30, 500))
    assert pi0.tag(words, BankConfig(**FULL_WINDOW)) == (6, 0)


def test_register_widths():
    """MIN_ET holds 10 bits and the window 31 bits."""
    words = words_of(maximum(4, 4, 300), maximum(11, 19, 200))
    figure = pi0.mass(words, 0, 5)
    bank = BankConfig(pi0_enable=1, pi0_min_et=1 << 10 | 199, pi0_mass_lo=1 << 31 | figure,
                      pi0_mass_hi=1 << 31 | figure)
    assert pi0.photons(words, bank) == [0, 5]
    assert pi0.tag(words, bank) == (0, 5)


# ----------------------------------------------------------------------------
# Chip words
# ----------------------------------------------------------------------------
def photon_lut(rng=None):
    """Photon for every LUT entry, or a random mix weighted to photons."""
    if rng is None:
        return [1] * 256
    return [int(value) for value in rng.choice(4, size=256, p=[0.15, 0.55, 0.15, 0.15])]


@pytest.mark.parametrize("cluster3", [0, 1])
def test_chip_words_random(cluster3):
    """Bits 29:26 of both ECAL frames against the pair of their own bits 17:0."""
    tagged = 0
    for seed in seeds_of("test_pi0_model", "chip_words"):
        rng = np.random.default_rng(seed + cluster3)
        for _ in range(25):
            towers = showers.shower_image(rng, showers=int(rng.integers(2, 12)))
            preshower, bipad = showers.preshower_bits(rng, towers)
            lanes = showers.crossing_payloads(towers, preshower, bipad)
            plain = BankConfig(cluster3=cluster3, fraction=int(rng.integers(0, 40)),
                               erase=int(rng.integers(0, 2)), pid_lut=photon_lut(rng),
                               polarity=int(rng.integers(0, 2)))
            off = cluster.crossing_result(lanes, plain)
            assert all(bits == 0 for bits in tag_bits(off.unerased_words + off.max_words))

            found = brute_pair(off.unerased_words, 0)
            figure = tower_mass(off.unerased_words, *found) if found else 0
            for low, high in ((0, MASS_TOP), (figure, figure), (figure + 1, MASS_TOP),
                              (0, max(figure - 1, 0))):
                bank = replace(plain, pi0_enable=1, pi0_min_et=int(rng.choice([0, 20])),
                               pi0_mass_lo=low, pi0_mass_hi=high)
                want = expected_tag(off.unerased_words, bank)
                result = cluster.crossing_result(lanes, bank)
                assert result.pion == want
                assert tag_bits(result.unerased_words) == bits_for(want)
                assert tag_bits(result.max_words) == bits_for(want)

                # nothing else of either frame moves
                mask = ~(0xF << 26)
                assert [w & mask for w in result.unerased_words] == off.unerased_words
                assert [w & mask for w in result.max_words] == off.max_words
                tagged += want is not None
    assert tagged > 40


def test_chip_worked_example():
    """The worked example built from towers, erase on, in both cluster modes."""
    towers = np.zeros(IMAGE_SHAPE, dtype=np.int64)
    towers[2, 3], towers[2, 4], towers[3, 3] = 150, 50, 100
    towers[9, 12], towers[9, 13], towers[10, 12] = 120, 30, 50
    towers[20, 6] = 90
    for cluster3 in (0, 1):
        bank = BankConfig(cluster3=cluster3, erase=1, pid_lut=photon_lut(),
                          pi0_enable=1, pi0_mass_lo=7_800_000, pi0_mass_hi=7_800_000)
        result = cluster.crossing_result(showers.crossing_payloads(towers), bank)
        assert [word & 0x3FF for word in result.unerased_words] == [300, 0, 0, 200, 90, 0, 0, 0]
        assert [(word >> 10) & 0x3F for word in result.unerased_words[:4:3]] == [0x13, 0x0C]
        assert result.pion == (0, 3)
        assert result.max_words[0] >> 26 == 1 | 3 << 1
        assert result.unerased_words[0] >> 26 == 1 | 3 << 1
        assert all(word >> 26 == 0 for word in result.max_words[1:])


def test_chip_parity_takes_the_tag():
    """A PID LUT read that fails its parity has flags 0, so no photon."""
    towers = np.zeros(IMAGE_SHAPE, dtype=np.int64)
    towers[2, 3], towers[9, 12] = 200, 150
    lanes = showers.crossing_payloads(towers)
    bank = BankConfig(pid_lut=photon_lut(), **FULL_WINDOW)
    assert cluster.crossing_result(lanes, bank).pion == (0, 3)
    bad = replace(bank, pid_parity_bad=[True] * 256)
    result = cluster.crossing_result(lanes, bad)
    assert result.parity_error and result.pion is None
    assert all(word >> 26 == 0 for word in result.max_words + result.unerased_words)


@pytest.mark.parametrize("added", [False, True])
def test_hcal_mode_sends_no_tag(added):
    """Combined words carry flag bit 16 like photons, yet bits 29:26 stay zero."""
    towers = np.zeros(IMAGE_SHAPE, dtype=np.int64)
    towers[2, 3], towers[9, 12] = 240, 200
    lanes = showers.crossing_payloads(towers)
    bank = BankConfig(chip_mode=1, **FULL_WINDOW)
    alone = cluster.crossing_result(lanes, bank).max_words
    for block in (0, 3):
        address = (alone[block] >> 10) & 0x3F
        lanes[18][block] = 250 | address << 10 | 1 << 16 | 0x3FFF << 18
        bank.route[4 * block + hcal.quadrant(address)] = [block, None, None, None]
        if added:
            bank.hcal_lut[0][address << 1] = 1 << (address & 0x1F)
    result = cluster.crossing_result(lanes, bank)
    flags = [(word >> 16) & 3 for word in result.max_words]
    assert flags[0] == flags[3] == (1 if added else 0)
    assert [word & 0x3FF for word in result.max_words][:4] == (
        [490, 0, 0, 450] if added else [240, 0, 0, 200])
    assert result.pion is None
    assert all(word >> 26 == 0 for word in result.max_words)


# ----------------------------------------------------------------------------
# Selector
# ----------------------------------------------------------------------------
def empty_sources():
    return [[0] * 8 for _ in range(16)]


def lead_word(et, address, partner, flags=1, position=0):
    return et | address << 10 | flags << 16 | position << 18 | 1 << 26 | partner << 27


def cand(et, ptype, lane, block, address):
    return et << 22 | ptype << 20 | lane << 16 | block << 13 | address << 7 | (BX & 0x7F)


def spec_select(values, count):
    """Indices of the selection of section 10.4, found bit by bit from bit 9."""
    threshold = 0
    for bit in range(9, -1, -1):
        trial = threshold | 1 << bit
        if sum(value >= trial for value in values.values()) >= count:
            threshold = trial
    above = [index for index in sorted(values) if values[index] > threshold]
    equal = [index for index in sorted(values) if values[index] == threshold]
    chosen = above + equal[:max(count - len(above), 0)]
    return sorted(chosen, key=lambda index: (-values[index], index))


def test_pair_et_saturates():
    """ETs 700 and 700 give a pair ET of 1023 in a type-3 candidate word."""
    sources = empty_sources()
    sources[2][0] = lead_word(700, 0x1B, 3, position=0x5C)
    sources[2][3] = 700 | 0x22 << 10 | 1 << 16
    assert pi0.pair_et(sources[2], 0) == 1023
    result = selector.select(sources, 0, [Slot(300, PION, 1), Slot(), Slot()], BX)
    assert result.cand_words[0] == cand(1023, PION, 2, 0, 0x1B)
    assert result.cand_words[1:] == [0] * 7
    assert result.max_words[4] == 0x5C


def test_pair_et_ties_and_order():
    sources = empty_sources()
    sources[5][1] = lead_word(400, 0x01, 6)
    sources[5][6] = 200 | 0x02 << 10 | 1 << 16
    sources[0][7] = lead_word(350, 0x03, 2)
    sources[0][2] = 250 | 0x04 << 10 | 1 << 16
    sources[9][4] = lead_word(500, 0x05, 0)
    sources[9][0] = 300 | 0x06 << 10 | 1 << 16
    result = selector.select(sources, 0, [Slot(0, PION, 1), Slot(0, PION, 4), Slot()], BX)
    assert result.cand_words[0] == cand(800, PION, 9, 4, 0x05)
    assert result.cand_words[1:4] == [0] * 3
    assert result.cand_words[4:8] == [cand(800, PION, 9, 4, 0x05), cand(600, PION, 0, 7, 0x03),
                                      cand(600, PION, 5, 1, 0x01), 0]

    # MIN_ET against the pair ET
    result = selector.select(sources, 0, [Slot(600, PION, 4), Slot(599, PION, 4), Slot()], BX)
    assert result.eligible[:2] == [1, 3]


def test_pion_eligibility():
    """Only ECAL lanes with bit 26, whatever the flags. Type 0 to 2 stay as they were."""
    sources = empty_sources()
    sources[1][2] = lead_word(300, 0x10, 5)
    sources[1][5] = 100 | 0x11 << 10 | 1 << 16
    sources[4][0] = lead_word(300, 0x12, 1, flags=0)
    sources[4][1] = 100 | 0x13 << 10 | 2 << 16
    sources[7][3] = lead_word(300, 0x14, 4)
    sources[7][4] = 100 | 0x15 << 10 | 1 << 16
    kind = 1 << 7
    slots = [Slot(0, PION, 4), Slot(0, PHOTON, 4), Slot(0, HADRON, 4)]
    result = selector.select(sources, kind, slots, BX)
    assert result.cand_words[0:4] == [cand(400, PION, 1, 2, 0x10), cand(400, PION, 4, 0, 0x12),
                                      0, 0]
    assert result.cand_words[4:8] == [cand(300, PHOTON, 1, 2, 0x10), cand(100, PHOTON, 1, 5, 0x11),
                                      0, 0]
    assert result.max_words[0:4] == [cand(300, HADRON, 7, 3, 0x14), cand(100, HADRON, 7, 4, 0x15),
                                     0, 0]


def test_own_block_and_several_leads():
    """A word naming its own block adds its own ET, and each lead is an input."""
    sources = empty_sources()
    sources[3][4] = lead_word(260, 0x2A, 4)
    sources[3][1] = lead_word(600, 0x01, 4)
    sources[3][6] = lead_word(100, 0x3F, 1)
    result = selector.select(sources, 0, [Slot(0, PION, 4), Slot(), Slot()], BX)
    assert result.cand_words[0:4] == [cand(860, PION, 3, 1, 0x01), cand(700, PION, 3, 6, 0x3F),
                                      cand(520, PION, 3, 4, 0x2A), 0]


@pytest.mark.parametrize("count", [0, 1, 2, 3, 4])
def test_random_type3_against_bit_search(count):
    """Type-3 slots against the bit-serial threshold of section 10.4."""
    selected = 0
    for seed in seeds_of("test_pi0_model", "selector_inputs"):
        rng = np.random.default_rng(seed + count)
        for _ in range(60):
            high = int(rng.choice([8, 300, 1024]))
            sources = [[int(rng.integers(0, high)) | int(rng.integers(0, 64)) << 10
                        | int(rng.integers(0, 4)) << 16 | int(rng.integers(0, 256)) << 18
                        | int(rng.random() < 0.3) << 26 | int(rng.integers(0, 8)) << 27
                        | int(rng.integers(0, 4)) << 30
                        for _ in range(8)] for _ in range(16)]
            kind = int(rng.integers(0, 1 << 16))
            min_et = int(rng.choice([0, int(rng.integers(0, 1024))]))
            slots = [Slot(min_et, PION, count), Slot(min_et, PHOTON, count),
                     Slot(int(rng.integers(0, 50)), PION, 4)]
            result = selector.select(sources, kind, slots, BX)

            # inputs and pair ETs straight from the words
            values = {}
            for lane in range(16):
                for block, word in enumerate(sources[lane]):
                    if kind >> lane & 1 or not word >> 26 & 1:
                        continue
                    partner = sources[lane][word >> 27 & 7]
                    pair = min((word & 0x3FF) + (partner & 0x3FF), 1023)
                    if pair > min_et:
                        values[8 * lane + block] = pair
            want = [cand(values[index], PION, index // 8, index % 8,
                         sources[index // 8][index % 8] >> 10 & 0x3F)
                    for index in spec_select(values, count)]
            assert result.cand_words[0:4] == want + [0] * (4 - len(want))
            offsets = 0
            for place, index in enumerate(spec_select(values, count)):
                offsets |= (sources[index // 8][index % 8] >> 18 & 0xFF) << (8 * place)
            assert result.max_words[4] == offsets
            assert result.eligible[0] == len(values)
            selected += len(want)

            # the photon slot is untouched by bit 26
            plain = [[word & 0x3FFFFFF for word in lane] for lane in sources]
            alone = selector.select(plain, kind, [Slot(), slots[1], Slot()], BX)
            assert result.cand_words[4:8] == alone.cand_words[4:8]
    assert count == 0 or selected > 30 * count


def test_chip_to_selector():
    """Tagged words of an ECAL chip give the lead's pair ET in the selector."""
    towers = np.zeros(IMAGE_SHAPE, dtype=np.int64)
    towers[2, 3], towers[9, 12], towers[30, 1] = 200, 150, 40
    bank = BankConfig(pid_lut=photon_lut(), **FULL_WINDOW)
    words = cluster.crossing_result(showers.crossing_payloads(towers), bank).max_words
    sources = empty_sources()
    sources[6] = words
    result = selector.select(sources, 0, [Slot(0, PION, 4), Slot(0, PHOTON, 4), Slot()], BX)
    lead_address = (words[0] >> 10) & 0x3F
    assert result.cand_words[0:4] == [cand(350, PION, 6, 0, lead_address), 0, 0, 0]
    assert [word >> 22 for word in result.cand_words[4:8]] == [200, 150, 40, 0]


# ----------------------------------------------------------------------------
# Cover points
# ----------------------------------------------------------------------------
@pytest.fixture
def recorded(tmp_path, monkeypatch):
    monkeypatch.setattr(fcov, "_path", str(tmp_path / "bins.json"))
    monkeypatch.setattr(fcov, "_hits", set())
    return fcov._hits


def pion_bins(hits):
    return {name for name in hits if name.startswith("pi0/")}


def test_cover_points_of_the_tag(recorded):
    """Each tag bin is hit by its case and not by its neighbour."""
    pair = words_of(maximum(3, 2, 300), maximum(12, 9, 200))
    three = words_of(maximum(3, 2, 300), maximum(12, 9, 200), maximum(7, 30, 100))
    tie = words_of(maximum(3, 2, 300), maximum(12, 9, 300))
    window = dict(pi0_enable=1, pi0_mass_lo=7_800_000, pi0_mass_hi=7_800_000)
    cases = [
        ("pi0/disabled", pair, BankConfig(pi0_mass_hi=MASS_TOP)),
        ("pi0/few_photons", pair[:3] + [0] * 5, BankConfig(**FULL_WINDOW)),
        ("pi0/below_lo", pair, BankConfig(pi0_enable=1, pi0_mass_lo=7_800_001,
                                          pi0_mass_hi=MASS_TOP)),
        ("pi0/above_hi", pair, BankConfig(pi0_enable=1, pi0_mass_hi=7_799_999)),
        ("pi0/three_photons", three, BankConfig(pi0_enable=1)),
        ("pi0/et_tie", tie, BankConfig(pi0_enable=1)),
        ("pi0/electron_excluded", words_of(maximum(3, 2, 300, flags=2)), BankConfig(pi0_enable=1)),
        ("pi0/min_et_equal", words_of(maximum(3, 2, 300)), BankConfig(pi0_enable=1,
                                                                       pi0_min_et=300)),
        ("pi0/columns_0_15", words_of(maximum(15, 3, 90), maximum(0, 3, 80)),
         BankConfig(pi0_enable=1)),
        ("pi0/rows_0_31", words_of(maximum(4, 31, 90), maximum(4, 0, 80)),
         BankConfig(pi0_enable=1)),
    ]
    for name, words, bank in cases:
        recorded.clear()
        pi0.cover(words, bank)
        assert name in pion_bins(recorded), name
    recorded.clear()
    pi0.cover(words_of(maximum(3, 2, 300), maximum(14, 3, 80)), BankConfig(**FULL_WINDOW))
    assert pion_bins(recorded) == {"pi0/tag"}

    recorded.clear()
    pi0.cover(pair, BankConfig(**window))
    assert pion_bins(recorded) == {"pi0/tag", "pi0/at_lo", "pi0/at_hi"}
    recorded.clear()
    pi0.cover(pair, BankConfig(cluster3=1, **window))
    assert "pi0/tag_3x3" in pion_bins(recorded)

    # the cluster model records the tag of the crossings it computes
    towers = np.zeros(IMAGE_SHAPE, dtype=np.int64)
    towers[2, 3], towers[9, 12] = 200, 150
    recorded.clear()
    cluster.crossing_result(showers.crossing_payloads(towers),
                            BankConfig(pid_lut=photon_lut(), **FULL_WINDOW))
    assert "pi0/tag" in recorded


def test_cover_points_of_the_selector(recorded):
    sources = empty_sources()
    sources[2][0] = lead_word(700, 0x1B, 3)
    sources[2][3] = 700 | 0x22 << 10 | 1 << 16
    sources[8][5] = lead_word(300, 0x01, 6)
    sources[8][6] = 200 | 0x02 << 10 | 1 << 16
    sources[11][1] = lead_word(250, 0x03, 2)
    sources[11][2] = 250 | 0x04 << 10 | 1 << 16
    selector.select(sources, 0, [Slot(0, PION, 1), Slot(), Slot()], BX)
    assert pion_bins(recorded) == {"pi0/slot_selected", "pi0/pair_et_saturated"}

    recorded.clear()
    selector.select(sources, 0, [Slot(0, PION, 3), Slot(0, PHOTON, 1), Slot()], BX)
    assert pion_bins(recorded) == {"pi0/slot_selected", "pi0/pair_et_saturated",
                                   "pi0/beside_photon", "pi0/pair_et_tie"}

    # leads without the photon flag leave the photon slot to the partners
    others = empty_sources()
    others[8][5] = lead_word(300, 0x01, 6, flags=0)
    others[8][6] = 200 | 0x02 << 10 | 1 << 16
    others[11][1] = lead_word(250, 0x03, 2, flags=0)
    others[11][2] = 250 | 0x04 << 10 | 1 << 16
    recorded.clear()
    selector.select(others, 0, [Slot(0, PION, 4), Slot(0, PHOTON, 4), Slot()], BX)
    assert pion_bins(recorded) == {"pi0/slot_selected", "pi0/pair_et_tie"}

