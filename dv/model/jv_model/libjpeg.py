"""libjpeg-turbo's jpeg_read_coefficients and ffmpeg as independent decoders."""

import shutil
import subprocess
from pathlib import Path

import numpy as np

from .decoder import COMPONENT_NAMES

SOURCE = Path(__file__).resolve().parent / "coeffs.c"


class ToolError(RuntimeError):
    """A tool or library that a check needs is missing or failed to build."""


def build_helper(build_dir):
    """Compile the coefficient dumper into build_dir, once per change of its source."""
    compiler = shutil.which("cc")
    if compiler is None:
        raise ToolError("no C compiler (cc) on PATH")
    build_dir = Path(build_dir)
    build_dir.mkdir(parents=True, exist_ok=True)
    binary = build_dir / "jv_coeffs"
    if binary.exists() and binary.stat().st_mtime >= SOURCE.stat().st_mtime:
        return binary
    command = [compiler, "-O2", "-o", str(binary), str(SOURCE), "-ljpeg"]
    built = subprocess.run(command, capture_output=True, text=True)
    if built.returncode != 0:
        raise ToolError(f"building the libjpeg helper failed:\n{built.stderr}")
    return binary


def read_coefficients(jpeg_bytes, build_dir, name="frame"):
    """Quantized coefficients as libjpeg-turbo reads them: {component: array[by][bx][64]} in natural order.

    Raises ValueError when libjpeg-turbo reports an error or a warning.
    """
    binary = build_helper(build_dir)
    build_dir = Path(build_dir)
    source = build_dir / f"{name}.jpg"
    dump = build_dir / f"{name}.coef"
    source.write_bytes(jpeg_bytes)
    if dump.exists():
        dump.unlink()
    run = subprocess.run([str(binary), str(source), str(dump)], capture_output=True, text=True)
    if run.returncode != 0:
        raise ValueError(f"libjpeg-turbo rejected the stream: {run.stderr.strip()}")
    raw = dump.read_bytes()
    lines = raw.split(b"\n")
    count = int(lines[0])
    shapes = []
    for line in lines[1:1 + count]:
        component_id, _, _, rows, columns = (int(value) for value in line.split())
        shapes.append((component_id, rows, columns))
    header_length = sum(len(line) + 1 for line in lines[:1 + count])
    values = np.frombuffer(raw[header_length:], dtype=np.int16).astype(np.int64)
    coefficients = {}
    offset = 0
    for index, (_, rows, columns) in enumerate(shapes):
        size = rows * columns * 64
        coefficients[COMPONENT_NAMES[index]] = values[offset:offset + size].reshape(rows, columns, 64)
        offset += size
    if offset != len(values):
        raise ValueError("coefficient dump length does not match its header")
    return coefficients


def write_sample(build_dir, width, height, gray=False, restart_rows=0, name="sample"):
    """A baseline JPEG that libjpeg-turbo writes with its default (Annex K) tables from noise."""
    binary = build_helper(build_dir)
    path = Path(build_dir) / f"{name}.jpg"
    command = [str(binary), "-w", str(path), str(width), str(height), str(int(gray)), str(restart_rows)]
    run = subprocess.run(command, capture_output=True, text=True)
    if run.returncode != 0:
        raise ToolError(f"libjpeg-turbo could not write a sample: {run.stderr.strip()}")
    return path.read_bytes()


def ffmpeg_decode_ok(jpeg_list, build_dir, name="sequence"):
    """Decode a Motion-JPEG sequence with ffmpeg; returns (ok, stderr).

    ok needs a clean exit, no message at error level and one decoded frame per
    JPEG. A missing ffmpeg raises ToolError.
    """
    ffmpeg = shutil.which("ffmpeg")
    if ffmpeg is None:
        raise ToolError("ffmpeg is not installed")
    build_dir = Path(build_dir)
    build_dir.mkdir(parents=True, exist_ok=True)
    sequence = build_dir / f"{name}.mjpeg"
    sequence.write_bytes(b"".join(jpeg_list))
    command = [
        ffmpeg, "-nostdin", "-v", "error", "-err_detect", "explode", "-xerror",
        "-f", "mjpeg", "-i", str(sequence), "-f", "framecrc", "-",
    ]
    run = subprocess.run(command, capture_output=True, text=True)
    frames = [line for line in run.stdout.splitlines() if line and not line.startswith("#")]
    ok = run.returncode == 0 and not run.stderr.strip() and len(frames) == len(jpeg_list)
    detail = run.stderr
    if run.returncode == 0 and len(frames) != len(jpeg_list):
        detail += f"\nffmpeg decoded {len(frames)} frames of {len(jpeg_list)}"
    return ok, detail
