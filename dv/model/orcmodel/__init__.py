from .chunks import frame, frame_stored, header, unframe, walk
from .desc import Codec, Descriptor, Err, Fault, Mode, Op, Record, Status, Width, WriteId
from .model import Expected, Outcome, run_job
from .rlev2 import DecodeResult, Encoder, RunType, decode
