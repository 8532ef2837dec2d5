#!/bin/sh
# =============================================================================
# regen.sh : regenerate every code table and generator
# =============================================================================
set -e
cd "$(dirname "$0")/.."

python3 codes/gen_code.py --name r889       --z 256 --rows 16 --cols 144 --seed 889
python3 codes/gen_code.py --name r889_z128  --z 128 --rows 16 --cols 144 --seed 889
python3 codes/gen_code.py --name r889_z64   --z 64  --rows 16 --cols 144 --seed 889
python3 codes/gen_code.py --name s1632      --z 256 --rows 16 --cols 32  --seed 1632
python3 codes/gen_code.py --name s1632_z128 --z 128 --rows 16 --cols 32  --seed 1632
python3 codes/gen_code.py --name s1632_z64  --z 64  --rows 16 --cols 32  --seed 1632
python3 codes/gen_code.py --name t_edge     --z 256 --rows 8  --cols 24  --seed 7 --light 9 --column 5:0,4,1,2 --column 13:0,1,2,3,4 --edge-shifts 4
python3 codes/gen_code.py --name t_edge_z128 --z 128 --rows 8 --cols 24  --seed 7 --light 9 --column 5:0,4,1,2 --column 13:0,1,2,3,4 --edge-shifts 4
python3 codes/gen_code.py --name t_edge_z64 --z 64  --rows 8  --cols 24  --seed 7 --light 9 --column 5:0,4,1,2 --column 13:0,1,2,3,4 --edge-shifts 4
python3 codes/gen_code.py --name l824_z16   --z 16  --rows 8  --cols 24  --seed 824
