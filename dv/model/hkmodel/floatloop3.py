"""Floating-point single-path loop with the overload check of the three-block machine."""

from . import floatloop, loop, loop3


def run_bank(image, x, dither=None, cset=None, origin=0):
    """The state is checked at every state point and restarts one step later."""
    bank = loop.decode_bank(image)
    k, a, b, sigma = loop.bank_values(bank)
    cset = loop3.prepare3(image) if cset is None else cset
    return floatloop.run_real(k, a, b, sigma, x, thr=cset.thr / 2.0 ** loop.FRAC,
                              dither=dither, period=12, delay=12, pushed=8, origin=origin)
