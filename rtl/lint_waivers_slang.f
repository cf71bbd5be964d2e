// Options for slang, each waiver with the reason above it.
