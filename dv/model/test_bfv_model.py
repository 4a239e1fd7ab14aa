# =============================================================================
# test_bfv_model.py : checks of the toy BFV and its two scaling paths
# =============================================================================

import random

import pytest

import rp_bfv as bf
import rp_ksw as ks
import rp_model as rm
from rp_tables import product

WORDS = (64, 32)


@pytest.fixture(scope="module", params=WORDS, ids=["w64", "w32"])
def toy(request):
    bset = bf.layout_set(request.param)
    rng = random.Random(request.param)
    keys = bf.keygen(bset, rng)
    messages = [bf.random_message(bset, rng) for _ in range(2)]
    ciphertexts = [bf.encrypt(bset, keys, m, rng) for m in messages]
    return bset, keys, messages, ciphertexts


def directed_columns(bset, level, rng, count=64):
    """Residue columns of values near 0, near +-Q_l / 2 and at random."""
    modulus = product(bset.q[:level])
    values = [0, 1, modulus - 1, modulus // 2, modulus // 2 + 1, (modulus - 1) // 2]
    values += [modulus // 2 + rng.randint(-1 << 20, 1 << 20) for _ in range(8)]
    values += [rng.randrange(modulus) for _ in range(count - len(values))]
    return values, bf.to_rns(values, bset.q[:level])


# -----------------------------------------------------------------------------
# Lift (modup int)
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("word_bits", WORDS)
@pytest.mark.parametrize("e", [16, 24, 32])
def test_lift_bound(word_bits, e):
    bset = bf.layout_set(word_bits)
    rng = random.Random(e)
    for level in range(1, len(bset.q) + 1):
        modulus = product(bset.q[:level])
        values, limbs = directed_columns(bset, level, rng)
        lifted = bf.behz_lift(bset, limbs, e)
        for x, c in zip(values, lifted):
            x_c = rm.centered(x, modulus)
            assert c - x_c in (-modulus, 0, modulus)
            assert 2 * abs(c) * (1 << e) < modulus * ((1 << e) + 2 * level)


@pytest.mark.parametrize("word_bits", WORDS)
def test_lift_uncentred_bound(word_bits):
    """With r in [0, m~) the lift is no longer centred, and its bound is Q_l (1 + l / m~)."""
    bset = bf.layout_set(word_bits)
    e = 16
    level = len(bset.q)
    modulus = bset.big_q
    values, limbs = directed_columns(bset, level, random.Random(7), count=512)
    lifted = bf.behz_lift_uncentred(bset, limbs, e)
    assert all(c % modulus == x for x, c in zip(values, lifted))
    assert all(0 <= c * (1 << e) < modulus * ((1 << e) + level) for c in lifted)
    assert sum(c > modulus // 2 for c in lifted) > len(lifted) // 4


# -----------------------------------------------------------------------------
# Scale (tqscale int)
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("word_bits", WORDS)
def test_scale_floor(word_bits):
    """The result lies in [round(t X / Q) - L, round(t X / Q)] for X inside the spec's range."""
    bset = bf.layout_set(word_bits)
    rng = random.Random(11)
    big_q, t = bset.big_q, bset.t
    k_a, count = len(bset.a), len(bset.q)
    limit = bset.big_b * (bset.m_sk // 2 - k_a + 1) * big_q // (2 * t)
    values = [rng.randint(-limit, limit) for _ in range(bset.n - 4)] + [0, 1, -1, limit]
    q_limbs = bf.to_rns(values, bset.q)
    a_limbs = bf.to_rns(values, bset.a)
    scaled = bf.behz_scale(bset, q_limbs, a_limbs)
    lowest = 0
    for x, z in zip(values, scaled):
        rounded = rm.round_div(t * x, big_q)
        assert rounded - count <= z <= rounded
        lowest = min(lowest, z - rounded)
    assert lowest < 0


@pytest.mark.parametrize("word_bits", WORDS)
def test_scale_matches_hps_residues(word_bits):
    """From the same tensor values the int result is at most L below the HPS result."""
    bset = bf.layout_set(word_bits)
    rng = random.Random(13)
    bound = int(bf.tensor_bound(bset, 16))
    values = [rng.randint(-bound, bound) for _ in range(bset.n)]
    behz = bf.behz_scale(bset, bf.to_rns(values, bset.q), bf.to_rns(values, bset.a))
    hps = bf.hps_scale(bset, bf.to_rns(values, bset.q + bset.p))
    assert all(0 <= h - b <= len(bset.q) for b, h in zip(behz, hps))


# -----------------------------------------------------------------------------
# Parameters
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("word_bits", WORDS)
def test_layout_set_fits(word_bits):
    bset = bf.layout_set(word_bits)
    assert bf.fits(bset, 16)
    limit = 60 if word_bits == 64 else 31
    assert all(prime.bit_length() <= limit for prime in bset.q + bset.p + bset.a)
    assert len(bset.q + bset.p + bset.a) <= 16
    assert len(set(bset.q + bset.p + bset.a)) == len(bset.q + bset.p + bset.a)


def test_small_base_does_not_fit():
    bset = bf.BfvSet.random(10, [50, 50], [60], [60, 30], 257, 64, seed=3)
    assert not bf.fits(bset, 16)


# -----------------------------------------------------------------------------
# Multiplication and noise
# -----------------------------------------------------------------------------

def test_fresh_decrypts(toy):
    bset, keys, messages, ciphertexts = toy
    for message, ciphertext in zip(messages, ciphertexts):
        assert bf.decrypt(bset, keys, ciphertext) == message
        assert bf.noise_bits(bset, keys, ciphertext, message) < 8


@pytest.mark.parametrize("path", ["behz", "hps"])
def test_multiply_decrypts(toy, path):
    bset, keys, messages, ciphertexts = toy
    result, steps = bf.multiply(bset, keys, ciphertexts[0], ciphertexts[1], path)
    expected = bf.message_product(bset, *messages)
    assert bf.decrypt(bset, keys, result) == expected
    assert bf.noise_bits(bset, keys, result, expected) < bf.budget_bits(bset) - 8
    extension = len(bset.a if path == "behz" else bset.p)
    assert [len(poly) for poly in steps["tensor"]] == [len(bset.q) + extension] * 3


def test_tensor_decrypts_under_square(toy):
    """Before relinearization the scaled triple decrypts under (1, s, s^2)."""
    bset, keys, messages, ciphertexts = toy
    _, steps = bf.multiply(bset, keys, ciphertexts[0], ciphertexts[1], "behz")
    square = bf.signed_ring_mul(keys.secret, keys.secret)
    values = ks.decrypt(bset.ksw_params, steps["scaled"], [keys.secret, square], len(bset.q))
    expected = bf.message_product(bset, *messages)
    big_q, t = bset.big_q, bset.t
    assert [rm.round_div(t * (v % big_q), big_q) % t for v in values] == expected


def test_chain_noise_within_one_bit(toy):
    bset, keys, messages, ciphertexts = toy
    depth = 4
    _, _, behz = bf.chain(bset, keys, ciphertexts[0], messages[0], "behz", depth)
    _, _, hps = bf.chain(bset, keys, ciphertexts[0], messages[0], "hps", depth)
    for level, (b, h) in enumerate(zip(behz, hps), 1):
        assert b["correct"] and h["correct"], f"level {level}"
        assert abs(b["bits"] - h["bits"]) <= 1.0, f"level {level}: BEHZ {b['bits']:.2f}, HPS {h['bits']:.2f}"


def test_chain_uncentred_lift_fails_noise(toy):
    """The deviation of the lift is caught by the same one-bit check at the first level."""
    bset, keys, messages, ciphertexts = toy
    _, _, wrong = bf.chain(bset, keys, ciphertexts[0], messages[0], "behz", 2, centred=False)
    _, _, hps = bf.chain(bset, keys, ciphertexts[0], messages[0], "hps", 2)
    assert all(w["bits"] - h["bits"] > 1.0 for w, h in zip(wrong, hps))
