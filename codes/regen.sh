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
python3 codes/gen_code.py --name r867       --z 256 --rows 16 --cols 120 --seed 867
python3 codes/gen_code.py --name r867_z64   --z 64  --rows 16 --cols 120 --seed 867
python3 codes/gen_code.py --name l420_z16   --z 16  --rows 4  --cols 20  --seed 420 --deal rows --profile 3:16 --parity-weight 3

LANES="--deal rows --column 0:0,4,8,12 --column 1:1,5,9,13 --column 2:2,6,10,14 --column 3:3,7,11,15
       --column 4:1,6,9,12 --column 5:1,6,9,15 --column 6:1,6,12,15 --column 7:1,9,12,15 --column 8:6,9,12,15
       --edge-shifts 2"
WEIGHTS="--deal rows --profile 1:3,5:3,9:3,20:2,4:9 --parity-weight 3 --edge-shifts 2"
R95="--deal rows --edge-shifts 2"
LIMITS="--deal rows --profile 1:7,5:132,17:1 --parity-identity --edge-shifts 4"

python3 codes/gen_code.py --name t_lanes      --z 256 --rows 16 --cols 48  --seed 404  $LANES
python3 codes/gen_code.py --name t_lanes_z64  --z 64  --rows 16 --cols 48  --seed 404  $LANES
python3 codes/gen_code.py --name t_weights    --z 256 --rows 20 --cols 40  --seed 1920 $WEIGHTS
python3 codes/gen_code.py --name t_weights_z64 --z 64 --rows 20 --cols 40  --seed 1920 $WEIGHTS
python3 codes/gen_code.py --name r95          --z 256 --rows 8  --cols 160 --seed 95   $R95
python3 codes/gen_code.py --name r95_z64      --z 64  --rows 8  --cols 160 --seed 95   $R95
python3 codes/gen_code.py --name t_limits     --z 256 --rows 20 --cols 160 --seed 704  $LIMITS
python3 codes/gen_code.py --name t_limits_z64 --z 64  --rows 20 --cols 160 --seed 704  $LIMITS

HOLD2="--deal rows --profile 12:2,4:14 --edge-shifts 2"
HOLD3="--deal rows --profile 14:2,4:14 --edge-shifts 2"

python3 codes/gen_code.py --name t_hold2_z64  --z 64  --rows 16 --cols 32  --seed 1202 $HOLD2
python3 codes/gen_code.py --name t_hold3_z64  --z 64  --rows 16 --cols 32  --seed 1403 $HOLD3
