import os
import sys

MODEL_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model")
if MODEL_DIR not in sys.path:
    sys.path.append(MODEL_DIR)
