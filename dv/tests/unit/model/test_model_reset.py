import copy
import sys
from pathlib import Path

import numpy as np

DV = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(DV / "model"))

import mxu_model as mm  # noqa: E402

ROWS = 8


def loaded_model(rng):
    """A model with random scratchpad bytes, both operand banks valid and every accumulator block written."""
    model = mm.MxuModel(rows=ROWS)
    model.write_spad(0, rng.integers(0, 256, 0x40000, dtype=np.uint8).tobytes())
    model.write_axi(0, rng.integers(0, 256, 0x80000, dtype=np.uint8).tobytes())
    for bank in range(2):
        model.push(mm.unpack(unit_b=0, in_fmt=mm.IN_INT8, release_step=1, spad_addr=0x1000 * bank, row_stride=16,
                             slot_stride=256, count=4, k_steps=1))
        model.push(mm.unpack(unit_b=1, in_fmt=mm.IN_INT8, release_step=1, spad_addr=0x8000 + 0x1000 * bank,
                             row_stride=16, slot_stride=16 * ROWS, count=8, k_steps=1))
    model.push(mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, clear=1, release_step=1,
                       passes=1, m_count=8, n_count=4, k_steps=1, acc_base=0, m_stride=4, n_stride=1, b_stride=1,
                       a_stride=1))
    model.push(mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, clear=1, release_step=0,
                       passes=1, m_count=8, n_count=4, k_steps=1, half=1, acc_base=0, m_stride=4, n_stride=1,
                       b_stride=1, a_stride=1))
    model.run()
    assert model.acc_defined.all() and model.region_valid[1].all()
    return model


def images(model):
    return [getattr(model, name).copy() for name in ("spad", "spad_defined", "acc", "acc_defined", "axi",
                                                     "axi_defined")]


def test_reset_keeps_ram_images():
    model = loaded_model(np.random.default_rng(3))
    model.sem_write(2, 3, 5)
    before = images(model)
    model.reset()
    for kept, now in zip(before, images(model)):
        assert np.array_equal(kept, now)
    assert not model.region_valid.any()
    assert model.write_bank == [0, 0] and model.read_bank == 0
    assert model.sem_value[2] == 0 and model.sem_max[2] == 15
    assert model.status == mm.Status()


def test_reset_forgets_writes_of_unfinished_commands():
    """Every byte and block that a command pushed since the last run() writes becomes undefined at a reset, and
    nothing else. The footprint is taken from a copy of the model that runs the same commands."""
    rng = np.random.default_rng(5)
    model = loaded_model(rng)
    commands = [
        mm.dma(dir_store=0, axi_addr=0x1000, spad_addr=0x7FF00, row_bytes=0x120, rows=3, axi_stride=0x400,
               spad_stride=0x800),
        mm.dma(dir_store=1, axi_addr=0x20010, spad_addr=0x300, row_bytes=0x50, rows=4, axi_stride=0x100,
               spad_stride=0x10),
        mm.math(op=mm.ELWADD, opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, clear=1, release_step=0, passes=1,
                m_count=2, n_count=1, k_steps=1, half=0, acc_base=7, m_stride=9, n_stride=3, b_stride=1,
                a_stride=1),
        mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, clear=0, release_step=1, passes=1,
                m_count=3, n_count=2, k_steps=1, half=1, acc_base=30, m_stride=5, n_stride=1, b_stride=1,
                a_stride=1),
        mm.pack(half=0, slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT32, acc_base=4, m_count=2, n_count=3,
                m_stride=1, n_stride=8, spad_addr=0x7E000, row_stride=0x400),
    ]
    ran = copy.deepcopy(model)
    ran.spad_written[:] = False
    ran.acc_written[:] = False
    for command in commands:
        ran.push(command)
    ran.run()
    store_rows = [0x20010 + 0x100 * r + np.arange(0x50) for r in range(4)]

    before = images(model)
    for command in commands:
        model.push(command)
    model.reset()
    spad, spad_defined, acc, acc_defined, axi, axi_defined = images(model)
    assert np.array_equal(spad, before[0]) and np.array_equal(acc, before[2]) and np.array_equal(axi, before[4])
    assert np.array_equal(spad_defined, before[1] & ~ran.spad_written)
    assert np.array_equal(acc_defined.all(axis=(2, 3)), ~ran.acc_written)
    expected_axi = before[5].copy()
    expected_axi[np.concatenate(store_rows)] = False
    assert np.array_equal(axi_defined, expected_axi)
    assert ran.spad_written[0x7FF00:].any() and ran.spad_written[:0x20].any()

    # once run, nothing is left for a later reset to forget
    model.write_spad(0x40000, bytes(0x100))
    model.reset()
    assert model.spad_defined[0x40000:0x40100].all()
