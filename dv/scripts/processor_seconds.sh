# Sourced by the check scripts. The shell's times must run in the shell whose children are counted,
# since a subshell starts with its counts at zero, so the caller writes its output to a file and this
# reads the children's line back as whole seconds.
children_seconds() {
  local total=0 value minutes rest
  for value in $(tail -n 1 "$1"); do
    minutes=${value%%m*}
    rest=${value#*m}
    total=$((total + 10#$minutes * 60 + 10#${rest%%.*}))
  done
  echo "$total"
}
