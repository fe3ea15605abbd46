#!/bin/sh
# Coverage data per run
#
# Put a wrapper in place of a freshly linked simulator, so that every run of it writes its
# own coverage data file into one folder, whichever script starts it. A new link clears the
# folder, because data from an older build would count lines that have moved.
set -e
sim=$1
data=$2

# Keep a wrapper that is already in place
if [ "$(head -c 2 "$sim")" != "#!" ]; then
  mv -f "$sim" "$sim.bin"
  rm -rf "$data"
fi
mkdir -p "$data"

cat > "$sim.tmp" <<WRAPPER
#!/bin/sh
# Coverage wrapper written by dv/coverage/wrap.sh
mkdir -p $data
exec "\$0.bin" +verilator+coverage+file+$data/\$\$-\$(date +%s%N).dat "\$@"
WRAPPER
chmod +x "$sim.tmp"
mv -f "$sim.tmp" "$sim"
echo "coverage: $sim writes its data to $data"
