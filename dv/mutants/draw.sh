#!/usr/bin/env bash
# Draw one-line faults: draw.sh CONTROL_COUNT DATAPATH_COUNT DEFAULT_TEST FILE...
# Appends the drawn rows to mutants.tsv; a line already in the table (same file and text) is never
# drawn again, and rows already in the table are left as they are. With DRAW_SINCE set to a commit,
# only lines added or changed since that commit are drawn.
set -euo pipefail
cd "$(dirname "$0")/../.."
control_count=$1
datapath_count=$2
default_test=$3
shift 3

table=dv/mutants/mutants.tsv
if [ ! -f "$table" ]; then
  {
    printf '# deliberate one-line RTL faults (test bugs for mutation testing), applied only to copies of the tree and never to rtl/\n'
    printf '# Rows that can be switched at run time share one schema copy, where +MUTANT=<id> selects one of them, and every other row gets a copy of its own.\n'
    printf 'id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest\tseed\twaiver\n'
  } > "$table"
fi

pool=$(mktemp)
taken=$(mktemp)
trap 'rm -f "$pool" "$taken"' EXIT
python3 dv/mutants/candidates.py "$@" | sort -t $'\t' -k1,1 -k2,2n > "$pool"

if [ -n "${DRAW_SINCE:-}" ]; then
  changed=$(mktemp)
  for file in "$@"; do
    git diff -U0 "$DRAW_SINCE" -- "$file" \
      | awk -v file="$file" '/^@@/ { split($3, range, ","); first = substr(range[1], 2)
                                     count = (range[2] == "") ? 1 : range[2]
                                     for (n = 0; n < count; n++) print file "\t" first + n }'
  done > "$changed"
  awk -F'\t' -v changed="$changed" 'BEGIN { while ((getline row < changed) > 0) keep[row] = 1 }
                                     ($1 "\t" $2) in keep' "$pool" > "$pool.since"
  mv "$pool.since" "$pool"
  rm -f "$changed"
fi
awk '!/^(#|id\t)/' "$table" | cut -f4,7 | sort > "$taken"

# ids continue from the highest one, so that a row that left the table never lends its id
last_id() { awk -F'\t' '!/^(#|id\t)/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table"; }

for class in control datapath; do
  count=$control_count
  [ "$class" = datapath ] && count=$datapath_count
  next_id=$(($(last_id) + 1))
  awk -F'\t' -v class="$class" '$3 == class' "$pool" \
    | awk -F'\t' -v taken="$taken" 'BEGIN { while ((getline row < taken) > 0) seen[row] = 1 } !(($1 "\t" $5) in seen)' \
    | shuf -n "$count" --random-source=<(yes darjeeling) \
    | while IFS=$'\t' read -r file line unit_class operator old new; do
        unit=$(basename "$file" .sv)
        printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t1\t-\n' "$next_id" "$unit" "$unit_class" "$file" \
          "$line" "$operator" "$old" "$new" "$default_test" >> "$table"
        next_id=$((next_id + 1))
      done
done
