"""LDPC decoder round, bit-exact fixed point and floating point."""

import os
import sys
from dataclasses import dataclass

import numpy as np

CIRC = 192
CODE_ROWS = 24
CODE_COLS = 196
PAYLOAD_CIRCS = 171
SHORT_CIRC = 171
MAX_ITERS = 4
NORMALIZATION = 7 / 8


def load_base_shift():
    try:
        import code_tables
    except ImportError:
        sys.path.append(os.path.dirname(os.path.abspath(__file__)))
        import code_tables

    return np.asarray(code_tables.load().base_shift, dtype=np.int64)


def limits(width):
    """LMAX and PMAX of an LLR width."""
    return (1 << (width - 1)) - 1, (1 << (width + 1)) - 1


def iteration_limit(local_iters):
    """K from the 3-bit start field, 0 and values above 4 mean 4."""
    local_iters = int(local_iters)
    return local_iters if 1 <= local_iters <= MAX_ITERS else MAX_ITERS


@dataclass(frozen=True)
class Layer:
    columns: np.ndarray
    shifts: np.ndarray
    # Bit index (column * 192 + offset) of check i and edge e, shape (degree, 192)
    bits: np.ndarray


class Schedule:
    """Layers of the base matrix with the shortened column left out."""

    def __init__(self, base_shift=None):
        base = load_base_shift() if base_shift is None else np.asarray(base_shift, dtype=np.int64)
        if base.shape != (CODE_ROWS, CODE_COLS):
            raise ValueError(f"base matrix shape {base.shape}")
        self.base = base
        checks = np.arange(CIRC)
        self.layers = []
        for row in range(CODE_ROWS):
            columns = np.flatnonzero(base[row] >= 0)
            columns = columns[columns != SHORT_CIRC]
            shifts = base[row, columns]
            bits = columns[:, None] * CIRC + (checks[None, :] + shifts[:, None]) % CIRC
            self.layers.append(Layer(columns, shifts, bits))

    def issue_cycles(self, circulants_per_cycle):
        """Issue cycles per layer, T_L."""
        if circulants_per_cycle == 1:
            return max(len(layer.columns) for layer in self.layers)
        even = [int(np.sum(layer.columns % 2 == 0)) for layer in self.layers]
        odd = [int(np.sum(layer.columns % 2 == 1)) for layer in self.layers]
        return max(max(even), max(odd))


@dataclass
class RoundResult:
    converged: bool
    iterations: int
    # Hard decisions of circulants 0 to 170, (171, 192) of 0 and 1
    hard: np.ndarray
    # Extrinsic of every circulant, (196, 192), circulant 171 zero
    extrinsic: np.ndarray
    # Posteriors at the end of the round, (196, 192)
    posterior: np.ndarray
    # Per iteration: layers that failed and hard decisions that changed
    failed_layers: list
    changed_bits: list


# Fixed point
def normalize(magnitude, width, iteration=1):
    """7/8 of a message magnitude, rounded down and saturated to `width` bits."""
    return np.minimum((7 * np.asarray(magnitude, dtype=np.int64)) >> 3, (1 << width) - 1)


def check_update(posterior, message_old, width, iteration=1, normalization=None):
    """One layer for all its checks: posteriors and old messages of shape (degree, checks).

    Returns the new messages and posteriors in the same shape. A study can pass
    another normalization, called with the magnitudes, the width and the iteration number.
    """
    _, pmax = limits(width)
    posterior = np.asarray(posterior, dtype=np.int64)
    message_old = np.asarray(message_old, dtype=np.int64)

    # Variable-to-check messages
    q = np.clip(posterior - message_old, -pmax, pmax)
    sign = q < 0
    magnitude = (normalization or normalize)(np.abs(q), width, iteration)

    # Minimum, second minimum and parity
    index = np.argmin(magnitude, axis=0)
    min1 = np.take_along_axis(magnitude, index[None, :], axis=0)[0]
    others = magnitude.copy()
    np.put_along_axis(others, index[None, :], np.iinfo(np.int64).max, axis=0)
    min2 = others.min(axis=0)
    parity = np.bitwise_xor.reduce(sign, axis=0)

    # New messages and posteriors
    edges = np.arange(magnitude.shape[0])[:, None]
    new_magnitude = np.where(edges == index[None, :], min2[None, :], min1[None, :])
    negative = parity[None, :] ^ sign
    message_new = np.where(negative, -new_magnitude, new_magnitude)
    posterior_new = np.clip(q + message_new, -pmax, pmax)
    return message_new, posterior_new


def channel_llrs(llr, width):
    """Loaded channel LLRs with -2^(W-1) taken as -LMAX and circulant 171 set aside."""
    lmax, _ = limits(width)
    llr = np.asarray(llr, dtype=np.int64).reshape(CODE_COLS, CIRC)
    if llr.min() < -lmax - 1 or llr.max() > lmax:
        raise ValueError(f"channel LLR out of the {width}-bit range")
    llr = np.maximum(llr, -lmax)
    llr[SHORT_CIRC] = 0
    return llr


def decode_round(llr, width, max_iters, schedule=None, normalization=None):
    """One decoder round on channel LLRs (196, 192) of `width` bits, at most `max_iters` iterations."""
    schedule = schedule or Schedule()
    lmax, _ = limits(width)
    channel = channel_llrs(llr, width)
    posterior = channel.reshape(-1).copy()
    messages = [np.zeros(layer.bits.shape, dtype=np.int64) for layer in schedule.layers]
    failed_layers, changed_bits = [], []
    converged = False
    iterations = 0

    for iteration in range(1, max_iters + 1):
        iterations = iteration
        failed, changed = [], np.zeros(posterior.shape, dtype=bool)
        for number, layer in enumerate(schedule.layers):
            before = posterior[layer.bits]
            if np.any(np.bitwise_xor.reduce(before < 0, axis=0)):
                failed.append(number)
            messages[number], after = check_update(before, messages[number], width, iteration,
                                                   normalization)
            changed[layer.bits] |= (after < 0) != (before < 0)
            posterior[layer.bits] = after
        failed_layers.append(failed)
        changed_bits.append(int(changed.sum()))
        if not failed and not changed.any():
            converged = True
            break

    posterior = posterior.reshape(CODE_COLS, CIRC)
    hard = (posterior[:PAYLOAD_CIRCS] < 0).astype(np.uint8)
    extrinsic = np.clip(posterior - channel, -lmax, lmax)
    extrinsic[SHORT_CIRC] = 0
    return RoundResult(converged, iterations, hard, extrinsic, posterior, failed_layers, changed_bits)


# Floating point
def decode_round_float(llr, max_iters=MAX_ITERS, schedule=None, normalization=NORMALIZATION):
    """Layered normalized min-sum with the same schedule and stopping rule, no quantization.

    Circulant 171 is left out as known zeros, whatever the input holds there.
    """
    schedule = schedule or Schedule()
    channel = np.asarray(llr, dtype=np.float64).reshape(CODE_COLS, CIRC).copy()
    channel[SHORT_CIRC] = 0.0
    posterior = channel.reshape(-1).copy()
    messages = [np.zeros(layer.bits.shape) for layer in schedule.layers]
    failed_layers, changed_bits = [], []
    converged = False
    iterations = 0

    for iteration in range(1, max_iters + 1):
        iterations = iteration
        failed, changed = [], np.zeros(posterior.shape, dtype=bool)
        for number, layer in enumerate(schedule.layers):
            before = posterior[layer.bits]
            if np.any(np.bitwise_xor.reduce(before < 0, axis=0)):
                failed.append(number)
            q = before - messages[number]
            sign = q < 0
            magnitude = normalization * np.abs(q)
            index = np.argmin(magnitude, axis=0)
            min1 = np.take_along_axis(magnitude, index[None, :], axis=0)[0]
            others = magnitude.copy()
            np.put_along_axis(others, index[None, :], np.inf, axis=0)
            min2 = others.min(axis=0)
            parity = np.bitwise_xor.reduce(sign, axis=0)
            edges = np.arange(magnitude.shape[0])[:, None]
            new_magnitude = np.where(edges == index[None, :], min2[None, :], min1[None, :])
            messages[number] = np.where(parity[None, :] ^ sign, -new_magnitude, new_magnitude)
            after = q + messages[number]
            changed[layer.bits] |= (after < 0) != (before < 0)
            posterior[layer.bits] = after
        failed_layers.append(failed)
        changed_bits.append(int(changed.sum()))
        if not failed and not changed.any():
            converged = True
            break

    posterior = posterior.reshape(CODE_COLS, CIRC)
    hard = (posterior[:PAYLOAD_CIRCS] < 0).astype(np.uint8)
    extrinsic = posterior - channel
    extrinsic[SHORT_CIRC] = 0.0
    return RoundResult(converged, iterations, hard, extrinsic, posterior, failed_layers, changed_bits)

