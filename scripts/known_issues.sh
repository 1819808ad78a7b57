# Names listed in one section of doc/known_issues.rst, sourced by the test scripts

# Print the names between double backquotes that match a pattern in a section
known_names() {
  local section=$1 pattern=$2
  awk -v title="$section" '$0 == title { inside = 1; getline; next }
       inside && /^-+$/ { exit }
       inside && NR > 1 { print prev }
       { prev = $0 }' doc/known_issues.rst | grep -oE "\`\`$pattern\`\`" | tr -d '`' | sort -u
}
