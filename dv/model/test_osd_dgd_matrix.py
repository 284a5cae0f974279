# ==============================================================================
# test_osd_dgd_matrix.py : DGD of T/2 matrix on the floating-point receiver
# ==============================================================================
"""Principal states at 0, 22.5 and 45 degrees, +100 and -100 ppm, QPSK and
16QAM, each alone on one subcarrier (P = 8). Outside CI, about a minute of
one core per case:

    cd dv/model && python3 -m pytest -q -s -p no:cacheprovider test_osd_dgd_matrix.py
"""

import pytest

from test_osd_cases import check_dgd_case

MATRIX = [(case, sc) for case in ("dgd_half_psp0", "dgd_half_psp22", "dgd_half_psp45")
          for sc in range(4)]


@pytest.mark.parametrize("case,sc", MATRIX)
def test_dgd_matrix(case, sc):
    check_dgd_case(case, sc)
