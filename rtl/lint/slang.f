// Every waiver has a comment on the line above it that gives its reason.
