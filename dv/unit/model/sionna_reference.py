"""Sionna's floating-point CRC-aided list-8 decoder on the test chain's code."""

import numpy as np
import torch
from py3gpp import helper
from sionna.phy.fec.polar import PolarSCLDecoder

import test_model as chain


def dci_offset(k, e, rnti):
    """Rate-matched frame and CRC-attached block of the all-zero payload.

    Sionna's CRC24C starts from zero and has no RNTI mask. CRC attachment,
    interleaving, polar encoding and rate matching are linear, so a DCI frame
    is the plain-CRC frame of the same payload plus this constant frame.
    """
    c = chain.attach_crc(np.zeros(k - 24, int), rnti)
    return c, chain.rate_match(chain.polar_encode(c, e), k, e)


class Reference:
    def __init__(self, k, e, rate_recover):
        code_length = 1 << chain.code_log_length(k, e)
        information = chain.information_set(k, e, code_length)
        frozen = np.setdiff1d(np.arange(code_length), information).astype(int)
        self.k = k
        self.e = e
        self.rate_recover = rate_recover
        self.interleave = np.asarray(helper.polar_precode_interleave(k), int)
        self.decoder = PolarSCLDecoder(frozen, code_length, list_size=8, crc_degree="CRC24C",
                                       ind_iil_inv=np.argsort(self.interleave), return_crc_status=True,
                                       precision="double", device="cpu")

    def decode(self, llrs, rnti):
        """CRC-attached blocks (frames, K) for LLRs (frames, E) with positive meaning 0, or None where the CRC fails."""
        c_offset, frame_offset = dci_offset(self.k, self.e, rnti)
        equivalent = np.asarray(llrs, float) * (1 - 2 * frame_offset)
        recovered = np.stack([self.rate_recover(row, self.k) for row in equivalent])

        # Sionna takes logits, log p(1) / p(0)
        with torch.no_grad():
            u, passed = self.decoder(torch.from_numpy(-recovered))
        u = u.numpy().astype(int)
        passed = passed.numpy()

        blocks = []
        for row, ok in zip(u, passed):
            if not ok:
                blocks.append(None)
                continue
            c = np.empty(self.k, int)
            c[self.interleave] = row
            blocks.append(c ^ c_offset)
        return blocks
