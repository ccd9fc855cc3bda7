#!/usr/bin/env bash
# Draw mutant rows for one unit: draw.sh COUNT TEST MODULE...
# DRAW_MATCH, an extended regular expression, keeps the draw to lines whose
# code matches it
set -euo pipefail

count=${1:?usage: draw.sh COUNT TEST MODULE...}
test_name=${2:?usage: draw.sh COUNT TEST MODULE...}
shift 2
[ $# -gt 0 ] || { echo "usage: draw.sh COUNT TEST MODULE..." >&2; exit 2; }
here=$(dirname "$0")
table=$here/table.tsv
faults=$here/faults.py

# Files of the unit
files=()
for module in "$@"; do
    for file in rtl/"$module".v rtl/"$module"_*.v; do
        [ -f "$file" ] && files+=("$file")
    done
done
[ ${#files[@]} -gt 0 ] || { echo "draw: no RTL files for $*" >&2; exit 1; }

# The stream only has to be the same on every machine, not secret
random_stream() {
    openssl enc -aes-256-ctr -md sha256 -nosalt -pass pass:"senecio-ec $1" </dev/zero 2>/dev/null |
        head -c 1048576
}

# Candidate lines not drawn before
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
cut -f2,3 "$table" | grep -v '^[#f]' | sort -u >"$work/taken" || true
cut -f2,4 "$table" | grep -v '^[#f]' | sort -u >"$work/taken_text" || true
python3 "$faults" candidates "${files[@]}" |
    while IFS=$'\t' read -r file line kind; do
        grep -qxF "$file"$'\t'"$line" "$work/taken" && continue

        # Edits above a drawn line move it, so its text is checked as well
        text=$(sed -n "${line}p" "$file" | sed 's#//.*##; s/^[[:space:]]*//; s/[[:space:]]*$//')
        grep -qxF "$file"$'\t'"$text" "$work/taken_text" && continue
        if [ -n "${DRAW_MATCH:-}" ] && ! grep -qE "$DRAW_MATCH" <<<"$text"; then
            continue
        fi
        printf '%s\t%s\t%s\n' "$file" "$line" "$kind"
    done >"$work/candidates"
grep -P '\tcontrol$' "$work/candidates" >"$work/control" || true
grep -P '\tdata$' "$work/candidates" >"$work/data" || true

# Half of the rows on control logic
want_control=$(((count + 1) / 2))
have_control=$(wc -l <"$work/control")
have_data=$(wc -l <"$work/data")
[ "$want_control" -le "$have_control" ] || want_control=$have_control
want_data=$((count - want_control))
[ "$want_data" -le "$have_data" ] || want_data=$have_data
want_control=$((count - want_data))
if [ "$want_control" -gt "$have_control" ]; then
    echo "draw: only $((have_control + have_data)) candidate lines for $count rows" >&2
    exit 1
fi
seed="$* $(grep -c '^m' "$table" || true)"
{
    shuf -n "$want_control" --random-source=<(random_stream "control $seed") "$work/control"
    shuf -n "$want_data" --random-source=<(random_stream "data $seed") "$work/data"
} >"$work/drawn"

# Rows
last=$(grep -o '^m[0-9]*' "$table" | tr -d m | sort -n | tail -n 1 || true)
number=$((10#${last:-0}))
while IFS=$'\t' read -r file line kind; do
    number=$((number + 1))
    fault=$(python3 "$faults" mutate "$file" "$line" "$number")
    old=$(cut -f1 <<<"$fault")
    new=$(cut -f2 <<<"$fault")
    module=$(basename "$file" .v)
    printf 'm%03d\t%s\t%s\t%s\t%s\t%s\t%s\tpending\t\n' \
        "$number" "$file" "$line" "$old" "$new" "$module" "$test_name" >>"$table"
    echo "m$(printf %03d $number) $file:$line ($kind, $(cut -f3 <<<"$fault"))"
done <"$work/drawn"
