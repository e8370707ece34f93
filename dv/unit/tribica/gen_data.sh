#!/bin/sh
# Rewrites the committed TriBiCa test images in dv/unit/tribica/data
set -e
cd "$(dirname "$0")/../../.."
gen=dv/unit/tribica/gen_tribica.py
python3 $gen --addr-w 9 --key-bits 32 --item-w 300 --keys 440 --seed 5 --out dv/unit/tribica/data/a9
python3 $gen --addr-w 11 --key-bits 22 --item-w 810 --keys 400 --seed 1 --out dv/unit/tribica/data/a11
python3 $gen --addr-w 12 --key-bits 27 --item-w 108 --keys 1500 --seed 1 --out dv/unit/tribica/data/a12
