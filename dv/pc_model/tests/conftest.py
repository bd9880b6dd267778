import os
import sys

HERE = os.path.dirname(__file__)
# the precoder's gen.py ahead of the detector's
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, ".."))
