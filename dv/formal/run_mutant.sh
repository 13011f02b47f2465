#!/bin/sh
# usage: run_mutant.sh NAME SBY TASK FILE SED_SCRIPT OUT_DIR
# Applies SED_SCRIPT to a copy of FILE, runs the proof task on the copy and passes only when
# the proof fails. Run from dv/formal, with paths relative to it.
set -u
name=$1 sby=$2 task=$3 file=$4 script=$5 out=$6

rm -rf "$out/$name"
mkdir -p "$out/$name"

# the proofs read the rtl folder whole, so the fault goes into a copy of it
cp -r ../../rtl "$out/$name/rtl"
copy=$out/$name/rtl/${file#../../rtl/}
sed "$script" "$file" > "$copy"
if cmp -s "$file" "$copy"; then
  echo "FAIL $name (the fault did not apply)"
  exit 1
fi
sed "s#^rtl ../../rtl\$#rtl $out/$name/rtl#" "$sby" > "$out/$name/proof.sby"
if ! grep -qx "rtl $out/$name/rtl" "$out/$name/proof.sby"; then
  echo "FAIL $name ($sby does not read the rtl folder)"
  exit 1
fi

sby -f "$out/$name/proof.sby" -d "$out/$name/$task" "$task" > "$out/$name/sby.log" 2>&1
rc=$?

# ABC names the failed output by its index; the witness map and the netlist give its source line
where() {
  python3 - "$out/$name/$task" "$out/$name/sby.log" <<'PY'
import json, re, sys
work, log = sys.argv[1], open(sys.argv[2]).read()
hit = re.search(r'Output (\d+) of miter .* asserted in frame (\d+)', log)
if not hit:
    print('no output named')
    sys.exit()
index, frame = int(hit.group(1)), hit.group(2)
check = json.load(open(work + '/model/design_aiger.ywa'))['asserts'][index][-1].lstrip('\\')
netlist = open(work + '/model/design_prep.il').read()
before = netlist[:netlist.find('_witness_.' + check + '\n')]
source = re.findall(r'attribute \\src "([^"]*)"', before[-2000:])
print('%s, frame %s' % (source[-1] if source else check, frame))
PY
}

case $rc in
  2) echo "PASS $name (caught: $(where))" ;;
  0) echo "FAIL $name (survived $task)"; exit 1 ;;
  *) echo "FAIL $name (proof ended with code $rc, see $out/$name/sby.log)"; exit 1 ;;
esac
