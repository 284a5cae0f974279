# ==============================================================================
# osd_theory.py : closed-form AWGN error rates
# ==============================================================================
"""Bit error rates of Gray QPSK and Gray 16QAM on the AWGN channel.

The SNR is Es/N0 (linear), the mean symbol energy over the noise density.

* QPSK, Gray: Pb = Q(sqrt(Es/N0)).
* Square 16QAM, Gray: the exact expression of K. Cho and D. Yoon, "On the
  general BER expression of one- and two-dimensional amplitude modulations",
  IEEE Trans. Commun., vol. 50, no. 7, 2002, for M = 16:
  Pb = 3/4 Q(sqrt(g/5)) + 1/2 Q(3 sqrt(g/5)) - 1/4 Q(5 sqrt(g/5)), g = Es/N0.
"""

import math

import numpy as np
from scipy import optimize, special


def qfunc(x):
    return 0.5 * special.erfc(np.asarray(x) / math.sqrt(2.0))


def db_to_lin(db):
    return 10.0 ** (np.asarray(db) / 10.0)


def ber_qpsk(snr_db):
    return qfunc(np.sqrt(db_to_lin(snr_db)))


def ber_16qam(snr_db):
    a = np.sqrt(db_to_lin(snr_db) / 5.0)
    return 0.75 * qfunc(a) + 0.5 * qfunc(3 * a) - 0.25 * qfunc(5 * a)


def ber(mod, snr_db):
    return ber_16qam(snr_db) if mod == "16qam" else ber_qpsk(snr_db)


def snr_for_ber(mod, target):
    """Es/N0 in dB at which the theory gives the target BER."""
    return optimize.brentq(lambda s: math.log(ber(mod, s)) - math.log(target), -5.0, 25.0)


def implied_snr_db(mod, measured_ber):
    """Es/N0 an ideal receiver needs for the measured BER."""
    return snr_for_ber(mod, measured_ber)
